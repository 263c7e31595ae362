// Functional coverage

  localparam int unsigned CORNER_WRAP_WINDOW = 0;
  localparam int unsigned CORNER_MULTICAST_ONE_FULL = 1;
  localparam int unsigned CORNER_COMMIT_BEFORE_CHANGE = 2;
  localparam int unsigned CORNER_BACKWARD_STEP_EDGE = 3;
  localparam int unsigned CORNER_ENTRIES_256 = 4;

  // Result code of every commit the model computed, by mode
  covergroup cg_commit_fault with function sample (int unsigned mode, int unsigned code);
    cp_mode: coverpoint mode {
      bins full = {MODE_FULL};
      bins add = {MODE_ADD};
      bins remove = {MODE_REMOVE};
    }
    cp_code: coverpoint code {
      bins accepted = {0};
      bins gen = {F_GEN};
      bins torn = {F_TORN};
      bins config_bad = {F_CONFIG};
      bins stale = {F_STALE};
      bins modified = {F_MODIFIED};
      bins add_state = {F_ADD_STATE};
      bins remove_state = {F_REMOVE_STATE};
      bins port_range = {F_PORT_RANGE};
      bins mask = {F_MASK};
      bins port_disabled = {F_PORT_DISABLED};
      bins class_unscheduled = {F_CLASS};
      bins frame_bytes = {F_BYTES};
      bins period = {F_PERIOD};
      bins offset = {F_OFFSET};
      bins bound_low = {F_BOUND_LOW};
      bins bound_high = {F_BOUND_HIGH};
      bins crc = {F_CRC};
      bins load = {F_LOAD};
      bins dup_id = {F_DUP_ID};
      bins unplaced = {F_UNPLACED};
      bins overflow = {F_OVERFLOW};
    }
    x_mode_code: cross cp_mode, cp_code;
  endgroup

  // Corner cases of the requirements
  covergroup cg_corner with function sample (int unsigned corner);
    cp_corner: coverpoint corner {
      bins wrap_window = {CORNER_WRAP_WINDOW};
      bins multicast_one_full = {CORNER_MULTICAST_ONE_FULL};
      bins commit_before_change = {CORNER_COMMIT_BEFORE_CHANGE};
      bins backward_step_edge = {CORNER_BACKWARD_STEP_EDGE};
      bins entries_256 = {CORNER_ENTRIES_256};
    }
  endgroup

  // List entries of every port after an accepted commit
  covergroup cg_entries with function sample (int unsigned count);
    cp_count: coverpoint count {
      bins one = {1};
      bins up_to_16 = {[2 : 16]};
      bins up_to_64 = {[17 : 64]};
      bins up_to_128 = {[65 : 128]};
      bins up_to_255 = {[129 : 255]};
      bins exactly_256 = {256};
    }
  endgroup

  // Window length in slots and egress ports of every placed stream
  covergroup cg_stream with function sample (int unsigned length, int unsigned width);
    cp_length: coverpoint length {
      bins three = {3};
      bins up_to_8 = {[4 : 8]};
      bins up_to_16 = {[9 : 16]};
      bins up_to_32 = {[17 : 32]};
      bins up_to_48 = {[33 : 48]};
      bins up_to_57 = {[49 : 57]};
    }
    cp_width: coverpoint width {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
      bins five = {5};
      bins six = {6};
      bins seven = {7};
    }
  endgroup

  // Time steps by direction and size in ns
  covergroup cg_step with function sample (int unsigned backward, int unsigned size);
    cp_direction: coverpoint backward {
      bins forward = {0};
      bins backward = {1};
    }
    cp_size: coverpoint size {
      bins under_1us = {[1 : 999]};
      bins under_10us = {[1000 : 9999]};
      bins exactly_10us = {10000};
      bins over_10us = {[10001 : 32'hFFFF_FFFF]};
    }
    x_direction_size: cross cp_direction, cp_size;
  endgroup

  cg_commit_fault cov_commit = new();
  cg_corner       cov_corner = new();
  cg_entries      cov_entries = new();
  cg_stream       cov_stream = new();
  cg_step         cov_step = new();

  int unsigned    commits_sampled;
  int unsigned    steps_sampled;
  bit             pending_seen;

  // True when every instance of stream i fits on port p alone, against the windows
  // of the given streams
  function automatic bit fits_alone(int unsigned i, int unsigned p, ref bit others[STREAMS]);
    bit occupied[SLOTS];
    int unsigned length = model.len_of(i);
    for (int j = 0; j < STREAMS; j++) begin
      if (!others[j] || !model.meta_egress[j][p]) continue;
      for (int n = 0; n < model.meta_inst[j]; n++)
        for (int k = 0; k < model.meta_len[j]; k++)
          occupied[(model.rec_shadow[p][16*j+n] + k) % SLOTS] = 1;
    end
    for (int n = 0; n < model.instances(i); n++) begin
      longint first;
      longint last;
      bit found = 0;
      model.start_range(i, n, first, last);
      for (longint s = first; s <= last && !found; s++) begin
        bit free = 1;
        for (int k = 0; k < length && free; k++) if (occupied[int'((s + k) % SLOTS)]) free = 0;
        if (!free) continue;
        found = 1;
        for (int k = 0; k < length; k++) occupied[int'((s + k) % SLOTS)] = 1;
      end
      if (!found) return 0;
    end
    return 1;
  endfunction

  // Unplaced multicast stream that fails on exactly one of its ports
  function automatic void sample_unplaced(int unsigned i, bit full_commit);
    bit others[STREAMS];
    int unsigned full_ports = 0;
    if ($countones(model.st[i].egress) < 2) return;

    // Take the streams placed ahead of it
    if (full_commit) begin
      foreach (model.order[k]) begin
        if (model.order[k] == i) break;
        others[model.order[k]] = model.placed[model.order[k]];
      end
    end else begin
      for (int j = 0; j < STREAMS; j++) others[j] = model.placed[j] && j != i;
    end

    for (int p = 0; p < PORTS; p++)
      if (model.st[i].egress[p] && !fits_alone(i, p, others)) full_ports++;
    if (full_ports == 1) cov_corner.sample(CORNER_MULTICAST_ONE_FULL);
  endfunction

  // Sample the commit the model has just computed
  function automatic void sample_commit();
    commit_result_t r = model.last_result;
    bit reached_placement;
    cov_commit.sample(model.last_mode, r.accept ? 0 : r.code);
    reached_placement = r.accept || r.code == F_UNPLACED || r.code == F_OVERFLOW;

    // Unplaced multicast streams
    if (reached_placement && model.last_mode == MODE_FULL) begin
      for (int i = 0; i < STREAMS; i++)
        if (model.st[i].valid && !model.placed[i]) sample_unplaced(i, 1);
    end else if (model.last_mode == MODE_ADD && !r.accept && r.code == F_UNPLACED) begin
      sample_unplaced(model.last_index, 0);
    end
    if (!r.accept) return;

    // Entry counts
    for (int p = 0; p < PORTS; p++) begin
      cov_entries.sample(model.count_shadow[p]);
      if (model.count_shadow[p] == GCL_DEPTH) cov_corner.sample(CORNER_ENTRIES_256);
    end

    // Placed windows, and a window wrapping the hypercycle end
    for (int i = 0; i < STREAMS; i++) begin
      bit wraps = 0;
      if (!model.placed[i]) continue;
      cov_stream.sample(model.meta_len[i], $countones(model.meta_egress[i]));
      for (int p = 0; p < PORTS; p++) begin
        if (!model.meta_egress[i][p]) continue;
        for (int n = 0; n < model.meta_inst[i]; n++)
          if (model.rec_shadow[p][16*i+n] + model.meta_len[i] > SLOTS) wraps = 1;
      end
      if (wraps) cov_corner.sample(CORNER_WRAP_WINDOW);
    end
  endfunction

  // Gate edge of any active list strictly after position from, up to size ns later
  function automatic bit edge_within(int unsigned from, int unsigned size);
    if (!model.active_valid) return 0;
    for (int p = 0; p < PORTS; p++) begin
      int unsigned count = model.count_active[p];
      for (int j = 0; j < count; j++) begin
        logic [63:0] entry = model.gcl_active[p][j];
        logic [63:0] previous = model.gcl_active[p][(j+count-1)%count];
        int unsigned distance;
        if (entry[63:56] == previous[63:56]) continue;
        distance = (int'(entry[22:0]) - int'(from) + CYCLE_NS) % CYCLE_NS;
        if (distance > 0 && distance <= size) return 1;
      end
    end
    return 0;
  endfunction

  // Sample a time step of the source, measured against the time that cycle k would
  // have held without it
  function automatic void sample_step(longint k);
    logic [127:0] previous_time = u_ptp.time_at(k - 1);
    logic [127:0] old_time = previous_time + (previous_time - u_ptp.time_at(k - 2));
    logic [127:0] new_time = u_ptp.time_at(k);
    bit backward = new_time < old_time;
    logic [127:0] size = u_ptp.whole_ns(backward ? old_time - new_time : new_time - old_time);
    if (size > 128'hFFFF_FFFF) size = 128'hFFFF_FFFF;
    cov_step.sample(backward, 32'(size));
    if (backward && edge_within(position_of(u_ptp.whole_ns(new_time)), 32'(size)))
      cov_corner.sample(CORNER_BACKWARD_STEP_EDGE);
  endfunction

  // Watch the model, the time source and the switch monitor
  always @(posedge clk) begin
    if (model.commits != commits_sampled) begin
      commits_sampled = model.commits;
      sample_commit();
    end
    while (steps_sampled < u_ptp.step_cycles.size()) begin
      sample_step(u_ptp.step_cycles[steps_sampled]);
      steps_sampled++;
    end
    if (switch_pending && !pending_seen && switch_late)
      cov_corner.sample(CORNER_COMMIT_BEFORE_CHANGE);
    pending_seen = switch_pending;
  end
