// Ingress filter types

package sag_flt_pkg;

  import sag_pkg::*;

  localparam int unsigned HYPER_W = 7;
  localparam int unsigned VIOL_W = 8;
  localparam int unsigned COUNTERS = 7;
  localparam int unsigned SWITCHED_W = 11;

  // Operation carried by a pipeline slot
  typedef enum logic [1:0] {
    OP_NONE    = 2'd0,
    OP_FRAME   = 2'd1,
    OP_READ    = 2'd2,
    OP_UNBLOCK = 2'd3
  } flt_op_e;

  // Per-stream state word, bits [31:20] are not shown on read-back
  typedef struct packed {
    logic                  last_valid;
    logic [HYPER_W-1:0]    last_hyper;
    logic [INST_W-1:0]     last_inst;
    logic [SWITCHED_W-1:0] switched;
    logic                  block;
    logic [VIOL_W-1:0]     viol;
  } flt_state_t;

  // Counter RAM word, count 0 is passes and count k is drops of reason k + 1
  typedef struct packed {
    flt_state_t                       state;
    logic [COUNTERS-1:0][CNT32_W-1:0] count;
  } flt_word_t;

  // Slot control, travels with every stage
  typedef struct packed {
    flt_op_e           op;
    logic [PORT_W-1:0] chan;
    logic              match;
    logic              in_range;
    logic              live;
    logic              bank;
    logic [7:0]        handle;
    logic [2:0]        cls;
    logic              unmatched_drop;
    logic              inactive;
    logic              wrong_port;
    logic              too_long;
    logic [7:0]        egress;
    logic [2:0]        ent_cls;
    logic              decided;
    logic              new_fit;
    logic [7:0]        new_egress;
    logic [2:0]        new_cls;
  } flt_ctl_t;

endpackage
