-- FRER operations and their messages

const
  CHANNELS: 2;
  STREAMS: 2;
  TAGS: 4;
  -- requests a requester may keep outstanding: no more than its tags, and more
  -- than a channel holds in the unit (the buffer and one per stream in flight)
  WINDOW: 4;
  RESETS_MAX: 1;
  VERSIONS: 2;

type
  channel_t: scalarset(CHANNELS);
  stream_t: 0..STREAMS - 1;
  tag_t: 0..TAGS - 1;
  count_t: 0..WINDOW;
  entry_t: 1..WINDOW;
  epoch_t: 0..RESETS_MAX;
  version_t: 0..VERSIONS - 1;
  visit_t: 0..STREAMS;

  mode_t: enum { MODE_OFF, MODE_RECOVER };
  command_kind_t: enum { WRITE_CFG, RESET_RCVY, CLEAR_CNT, READ };
  source_kind_t: enum { FRAME, COMMAND, VISIT };
  software_state_t: enum { SW_IDLE, SW_WAITING };
  sweep_state_t: enum { SWEEP_IDLE, SWEEP_VISITING, SWEEP_ENDING };

  -- frame request, from a requester to its channel buffer
  request_t: record
    valid: boolean;
    tag: tag_t;
    stream: stream_t;
    epoch: epoch_t;
  end;

  -- command, from the command port to the pipeline
  command_t: record
    valid: boolean;
    kind: command_kind_t;
    stream: stream_t;
    mode: mode_t;
  end;

  -- visit, from the sweep to the pipeline
  visit_msg_t: record
    valid: boolean;
    stream: stream_t;
  end;

  -- operation between issue and write-back
  operation_t: record
    kind: source_kind_t;
    stream: stream_t;
    version: version_t;
    channel: channel_t;
    tag: tag_t;
    epoch: epoch_t;
    command: command_kind_t;
    mode: mode_t;
  end;

  -- answer, from the pipeline to a requester
  answer_t: record
    tag: tag_t;
    epoch: epoch_t;
    take_any: boolean;
  end;

  -- command done, from the pipeline to the command port
  done_t: record
    kind: command_kind_t;
    stream: stream_t;
    version: version_t;
  end;

  stream_state_t: record
    mode: mode_t;
    take_any: boolean;
    version: version_t;
  end;

  outstanding_t: record
    tag: tag_t;
    epoch: epoch_t;
  end;

  requester_t: record
    next_tag: tag_t;
    count: count_t;
    list: array [entry_t] of outstanding_t;
  end;

var
  -- unit
  ready: boolean;
  epoch: epoch_t;
  streams: array [stream_t] of stream_state_t;
  buffer: array [channel_t] of request_t;
  command: command_t;
  visit: visit_msg_t;
  flight: array [1..STREAMS] of operation_t;
  flight_count: 0..STREAMS;

  -- sweep
  sweep: sweep_state_t;
  next_visit: visit_t;

  -- outside the unit
  requesters: array [channel_t] of requester_t;
  software: software_state_t;
  software_kind: command_kind_t;
  software_stream: stream_t;

  -- checker state: the version each stream's next operation must read, and
  -- whether a command has left it waiting for a frame to be taken with TakeAny
  expected: array [stream_t] of version_t;
  take_any_due: array [stream_t] of boolean;

function in_flight(stream: stream_t): boolean;
begin
  for slot := 1 to STREAMS do
    if slot <= flight_count then
      if flight[slot].stream = stream then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure reset_streams();
begin
  for stream: stream_t do
    streams[stream].mode := MODE_OFF;
    streams[stream].take_any := true;
    streams[stream].version := 0;
    expected[stream] := 0;
    take_any_due[stream] := false;
  end;
end;

procedure clear_pipeline();
begin
  for channel: channel_t do
    undefine buffer[channel];
    buffer[channel].valid := false;
  end;
  undefine command;
  command.valid := false;
  undefine visit;
  visit.valid := false;
  undefine flight;
  flight_count := 0;
  sweep := SWEEP_IDLE;
  undefine next_visit;
end;

-- Renumber a channel's tags from its oldest outstanding request, which keeps the
-- requester's tag counter from multiplying the states
procedure normalise(channel: channel_t);
  var shift: tag_t;
begin
  alias requester: requesters[channel] do
    if requester.count = 0 then
      shift := requester.next_tag;
    else
      shift := requester.list[1].tag;
    end;
    requester.next_tag := (requester.next_tag + TAGS - shift) % TAGS;
    for entry: entry_t do
      if entry <= requester.count then
        requester.list[entry].tag := (requester.list[entry].tag + TAGS - shift) % TAGS;
      end;
    end;
    if buffer[channel].valid then
      buffer[channel].tag := (buffer[channel].tag + TAGS - shift) % TAGS;
    end;
    for slot := 1 to STREAMS do
      if slot <= flight_count then
        if flight[slot].kind = FRAME & flight[slot].channel = channel then
          flight[slot].tag := (flight[slot].tag + TAGS - shift) % TAGS;
        end;
      end;
    end;
  end;
end;

-- Take an answer at the requester, discarding requests that the answer shows were lost
procedure receive_answer(channel: channel_t; answer: answer_t);
  var found: boolean;
begin
  alias requester: requesters[channel] do
    if requester.count = 0 then
      error "answer with no request outstanding";
    end;

    -- drop older requests whose tag does not match
    found := false;
    while !found & requester.count > 0 do
      if requester.list[1].tag = answer.tag then
        found := true;
      else
        if requester.list[1].epoch = answer.epoch then
          error "answer lost or out of order without a reset";
        end;
        for entry := 1 to WINDOW - 1 do
          requester.list[entry] := requester.list[entry + 1];
        end;
        undefine requester.list[WINDOW];
        requester.count := requester.count - 1;
      end;
    end;
    if !found then
      error "answer matches no outstanding request";
    end;

    -- pair it with its frame
    if requester.list[1].epoch != answer.epoch then
      error "answer paired with the wrong frame";
    end;
    for entry := 1 to WINDOW - 1 do
      requester.list[entry] := requester.list[entry + 1];
    end;
    undefine requester.list[WINDOW];
    requester.count := requester.count - 1;
  end;
  normalise(channel);
end;

procedure receive_done(done: done_t);
begin
  if software != SW_WAITING then
    error "command done with no command running";
  end;
  if done.kind != software_kind | done.stream != software_stream then
    error "command done for another command";
  end;
  software := SW_IDLE;
  undefine software_kind;
  undefine software_stream;
end;

procedure receive_visit_done(stream: stream_t);
begin
  if sweep = SWEEP_ENDING & stream = STREAMS - 1 then
    sweep := SWEEP_IDLE;
  elsif sweep = SWEEP_IDLE then
    error "visit done with no sweep running";
  end;
end;

-- Issue an operation, which reads its stream and holds it until write-back
procedure issue(var operation: operation_t);
begin
  if in_flight(operation.stream) then
    error "two operations on one stream in flight";
  end;
  if streams[operation.stream].version != expected[operation.stream] then
    error "stale read";
  end;
  operation.version := streams[operation.stream].version;
  expected[operation.stream] := (expected[operation.stream] + 1) % VERSIONS;
  flight_count := flight_count + 1;
  flight[flight_count] := operation;
end;

startstate "reset"
begin
  ready := true;
  epoch := 0;
  reset_streams();
  clear_pipeline();
  for channel: channel_t do
    requesters[channel].next_tag := 0;
    requesters[channel].count := 0;
    undefine requesters[channel].list;
  end;
  software := SW_IDLE;
  undefine software_kind;
  undefine software_stream;
end;

-- Requester sends a frame request
ruleset channel: channel_t; stream: stream_t do
rule "send frame request"
  ready & !buffer[channel].valid & requesters[channel].count < WINDOW
==>
begin
  alias requester: requesters[channel] do
    buffer[channel].valid := true;
    buffer[channel].tag := requester.next_tag;
    buffer[channel].stream := stream;
    buffer[channel].epoch := epoch;
    requester.count := requester.count + 1;
    requester.list[requester.count].tag := requester.next_tag;
    requester.list[requester.count].epoch := epoch;
    requester.next_tag := (requester.next_tag + 1) % TAGS;
  end;
  normalise(channel);
end;
end;

-- Command port writes a command
-- A write refused with BUSY during the walk changes nothing, so it is left out
ruleset kind: command_kind_t; stream: stream_t; mode: mode_t do
rule "write command"
  ready & software = SW_IDLE & (kind = WRITE_CFG | mode = MODE_OFF)
==>
begin
  if command.valid then
    error "command written while one is pending";
  end;
  command.valid := true;
  command.kind := kind;
  command.stream := stream;
  if kind = WRITE_CFG then
    command.mode := mode;
  end;
  software := SW_WAITING;
  software_kind := kind;
  software_stream := stream;
end;
end;

-- Prescaler ticks while no sweep runs
rule "tick"
  ready & sweep = SWEEP_IDLE
==>
begin
  sweep := SWEEP_VISITING;
  next_visit := 0;
  visit.valid := true;
  visit.stream := 0;
end;

-- Pipeline issues a frame request
ruleset channel: channel_t do
rule "issue frame"
  buffer[channel].valid & flight_count < STREAMS & !in_flight(buffer[channel].stream)
==>
  var operation: operation_t;
begin
  undefine operation;
  operation.kind := FRAME;
  operation.stream := buffer[channel].stream;
  operation.channel := channel;
  operation.tag := buffer[channel].tag;
  operation.epoch := buffer[channel].epoch;
  issue(operation);
  undefine buffer[channel];
  buffer[channel].valid := false;
end;
end;

-- Pipeline issues the command
rule "issue command"
  command.valid & flight_count < STREAMS & !in_flight(command.stream)
==>
  var operation: operation_t;
begin
  undefine operation;
  operation.kind := COMMAND;
  operation.stream := command.stream;
  operation.command := command.kind;
  if command.kind = WRITE_CFG then
    operation.mode := command.mode;
  end;
  issue(operation);
  undefine command;
  command.valid := false;
end;

-- Pipeline issues a visit, and the sweep moves to the next handle
rule "issue visit"
  visit.valid & flight_count < STREAMS & !in_flight(visit.stream)
==>
  var operation: operation_t;
begin
  undefine operation;
  operation.kind := VISIT;
  operation.stream := visit.stream;
  issue(operation);
  next_visit := next_visit + 1;
  if next_visit = STREAMS then
    sweep := SWEEP_ENDING;
    undefine visit;
    visit.valid := false;
  else
    visit.stream := next_visit;
  end;
end;

-- Pipeline writes back its oldest operation and sends its answer
ruleset timeout: boolean do
rule "write back"
  flight_count > 0 & (!timeout | flight[1].kind = VISIT)
==>
  var operation: operation_t;
  var answer: answer_t;
  var done: done_t;
begin
  operation := flight[1];
  for slot := 1 to STREAMS - 1 do
    flight[slot] := flight[slot + 1];
  end;
  undefine flight[STREAMS];
  flight_count := flight_count - 1;

  alias stream: streams[operation.stream] do
    if stream.version != operation.version then
      error "lost write";
    end;
    stream.version := (operation.version + 1) % VERSIONS;

    -- apply the operation
    switch operation.kind
    case FRAME:
      undefine answer;
      answer.tag := operation.tag;
      answer.epoch := operation.epoch;
      answer.take_any := stream.mode = MODE_RECOVER & stream.take_any;
      if stream.mode = MODE_RECOVER then
        if take_any_due[operation.stream] & !answer.take_any then
          error "first frame after a recovery reset not taken with TakeAny";
        end;
        take_any_due[operation.stream] := false;
      end;
      if answer.take_any then
        stream.take_any := false;
      end;
      receive_answer(operation.channel, answer);
    case COMMAND:
      if operation.command = RESET_RCVY
         | operation.command = WRITE_CFG & operation.mode = MODE_RECOVER & stream.mode != MODE_RECOVER then
        take_any_due[operation.stream] := true;
      end;
      switch operation.command
      case WRITE_CFG:
        if operation.mode = MODE_RECOVER & stream.mode != MODE_RECOVER then
          stream.take_any := true;
        end;
        stream.mode := operation.mode;
      case RESET_RCVY:
        stream.take_any := true;
      case CLEAR_CNT, READ:
      end;
      done.kind := operation.command;
      done.stream := operation.stream;
      done.version := operation.version;
      receive_done(done);
    case VISIT:
      -- a recovery timeout sets TakeAny
      if timeout & stream.mode = MODE_RECOVER then
        stream.take_any := true;
      end;
      receive_visit_done(operation.stream);
    end;
  end;
end;
end;

-- Reset in the middle of traffic
rule "reset"
  epoch < RESETS_MAX
==>
begin
  epoch := epoch + 1;
  ready := false;
  reset_streams();
  clear_pipeline();
  if software = SW_WAITING then
    -- CMD_BUSY reads 0 after the reset with no CMD_DONE, so the command is known lost
    software := SW_IDLE;
    undefine software_kind;
    undefine software_stream;
  end;
end;

-- Initialisation walk ends
rule "initialisation done"
  !ready
==>
begin
  ready := true;
end;

invariant "one operation per stream in flight"
  forall slot: 1..STREAMS do
    forall other: 1..STREAMS do
      (slot < other & other <= flight_count) -> flight[slot].stream != flight[other].stream
    end
  end;

invariant "outstanding tags are distinct"
  forall channel: channel_t do
    forall first: entry_t do
      forall second: entry_t do
        (first < second & second <= requesters[channel].count) ->
          requesters[channel].list[first].tag != requesters[channel].list[second].tag
      end
    end
  end;

-- A requester whose window is full sends nothing more, so it learns of lost
-- requests only from an answer that is still to come
invariant "a requester with a full window has a request in the unit"
  forall channel: channel_t do
    requesters[channel].count < WINDOW
    | buffer[channel].valid
    | exists slot: 1..STREAMS do
        slot <= flight_count & flight[slot].kind = FRAME & flight[slot].channel = channel
      end
  end;
