-- FRER operation pipeline

const
  CHANNELS: 2;
  STREAMS: 2;
  -- streams that requests and commands may name (1 puts them all on stream 0)
  REQUEST_STREAMS: 2;
  -- (REQUEST_STREAMS + 1) ^ CHANNELS, written out because Murphi has no power
  REQUEST_SETS: 9;

  SOURCES: CHANNELS + 2;
  COMMAND: CHANNELS;
  SWEEP: CHANNELS + 1;

  WRITE_LAG: 7;
  ANSWER_LAG: 8;
  TICK_PERIOD: 64;
  -- each source ahead of a waiting one is granted within WRITE_LAG + 1 cycles
  -- of the grant before it, and its own previous grant can be the first of them
  WAIT_BOUND: (WRITE_LAG + 1) * SOURCES - 2;
  -- true: a source whose handle is in flight keeps its turn and the slot stays
  -- empty; false: it is skipped, which can starve it
  HOLD_TURN: true;
  OUTSTANDING_MAX: 6;

type
  channel_t: 0..CHANNELS - 1;
  source_t: 0..SOURCES - 1;
  stream_t: 0..STREAMS - 1;
  age_t: 1..ANSWER_LAG;
  version_t: 0..1;
  position_t: 0..OUTSTANDING_MAX;
  wait_t: 0..WAIT_BOUND + TICK_PERIOD + 1;
  visit_t: 0..STREAMS;

  operation_t: record
    valid: boolean;
    source: source_t;
    stream: stream_t;
    version: version_t;
    position: position_t;
  end;

  buffer_t: record
    full: boolean;
    stream: stream_t;
    position: position_t;
  end;

var
  -- arbiter
  phase: 0..1;
  last: source_t;

  -- sources
  buffer: array [channel_t] of buffer_t;
  command_valid: boolean;
  command_stream: stream_t;
  command_busy: boolean;
  sweep_busy: boolean;
  next_visit: visit_t;

  -- pipeline, pipe[a] was issued a cycles ago
  pipe: array [age_t] of operation_t;
  ram: array [stream_t] of version_t;

  -- checker state
  expected: array [stream_t] of version_t;
  outstanding: array [channel_t] of position_t;

  -- One counter only, to keep the states few: each start state watches one
  -- source's wait, or for the sweep the cycles since its tick
  watched: source_t;
  wait: wait_t;

function requesting(source: source_t): boolean;
begin
  if source < CHANNELS then
    return buffer[source].full;
  elsif source = COMMAND then
    return command_valid;
  else
    return sweep_busy & next_visit < STREAMS;
  end;
end;

function handle(source: source_t): stream_t;
begin
  if source < CHANNELS then
    return buffer[source].stream;
  elsif source = COMMAND then
    return command_stream;
  else
    return next_visit;
  end;
end;

function in_flight(stream: stream_t): boolean;
begin
  for age: age_t do
    if age <= WRITE_LAG then
      if pipe[age].valid then
        if pipe[age].stream = stream then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function owned_by(operation: operation_t; source: source_t): boolean;
begin
  if !operation.valid then
    return false;
  end;
  return operation.source = source;
end;

function operations_of(channel: channel_t): 0..ANSWER_LAG;
  var count: 0..ANSWER_LAG;
begin
  count := 0;
  for age: age_t do
    if owned_by(pipe[age], channel) then
      count := count + 1;
    end;
  end;
  return count;
end;

procedure clear_operation(var operation: operation_t);
begin
  undefine operation;
  operation.valid := false;
end;

procedure clear_buffer(var entry: buffer_t);
begin
  undefine entry;
  entry.full := false;
end;

function sweep_ends(): boolean;
begin
  if !owned_by(pipe[WRITE_LAG], SWEEP) then
    return false;
  end;
  return pipe[WRITE_LAG].stream = STREAMS - 1;
end;

function channel_choice(requests: 0..REQUEST_SETS - 1; channel: channel_t): 0..REQUEST_STREAMS;
  var rest: 0..REQUEST_SETS - 1;
  var step: 0..CHANNELS;
begin
  rest := requests;
  step := 0;
  while step < channel do
    rest := rest / (REQUEST_STREAMS + 1);
    step := step + 1;
  end;
  return rest % (REQUEST_STREAMS + 1);
end;

-- Offer an input only where it is taken, to avoid firing rules that change nothing
function inputs_taken(requests: 0..REQUEST_SETS - 1; command: 0..REQUEST_STREAMS; tick: boolean): boolean;
begin
  for channel: channel_t do
    if channel_choice(requests, channel) != REQUEST_STREAMS & buffer[channel].full then
      return false;
    end;
  end;
  if command != REQUEST_STREAMS & (command_valid | command_busy) then
    return false;
  end;
  -- A tick may come in any cycle in which the sweep is idle or ends, more often
  -- than the prescaler gives one
  return !tick | !sweep_busy | sweep_ends();
end;

ruleset observed: source_t do
startstate "reset"
begin
  watched := observed;
  phase := 0;
  last := SOURCES - 1;
  for channel: channel_t do
    clear_buffer(buffer[channel]);
    outstanding[channel] := 0;
  end;
  command_valid := false;
  undefine command_stream;
  command_busy := false;
  sweep_busy := false;
  undefine next_visit;
  for age: age_t do
    clear_operation(pipe[age]);
  end;
  for stream: stream_t do
    ram[stream] := 0;
    expected[stream] := 0;
  end;
  undefine wait;
end;
end;

ruleset requests: 0..REQUEST_SETS - 1; command: 0..REQUEST_STREAMS; tick: boolean do
rule "cycle"
  inputs_taken(requests, command, tick)
==>
  var choice: array [channel_t] of 0..REQUEST_STREAMS;
  var found: boolean;
  var held: boolean;
  var grant: source_t;
  var candidate: source_t;
  var issued: operation_t;
  var writer: operation_t;
  var answer: operation_t;
  var owner: channel_t;
  var was_requesting: array [source_t] of boolean;
begin
  -- decode the inputs of this cycle
  for channel: channel_t do
    choice[channel] := channel_choice(requests, channel);
  end;
  for source: source_t do
    was_requesting[source] := requesting(source);
  end;

  -- arbitrate in even cycles only
  found := false;
  held := false;
  undefine grant;
  if phase = 0 then
    for step := 1 to SOURCES do
      candidate := (last + step) % SOURCES;
      if !found & !held & requesting(candidate) then
        if !in_flight(handle(candidate)) then
          found := true;
          grant := candidate;
        elsif HOLD_TURN then
          held := true;
        end;
      end;
    end;
  end;

  -- check the one RAM port
  writer := pipe[WRITE_LAG];
  if found & writer.valid then
    error "RAM read and write in the same cycle";
  end;

  -- issue and read
  clear_operation(issued);
  if found then
    issued.valid := true;
    issued.source := grant;
    issued.stream := handle(grant);
    if ram[issued.stream] != expected[issued.stream] then
      error "stale read: an operation read a stream before its predecessor wrote it";
    end;
    issued.version := ram[issued.stream];
    expected[issued.stream] := (expected[issued.stream] + 1) % 2;
    if grant < CHANNELS then
      issued.position := buffer[grant].position;
    end;
  end;

  -- write back
  if writer.valid then
    if ram[writer.stream] != writer.version then
      error "lost write: a write-back overwrote a version its operation did not read";
    end;
    ram[writer.stream] := (writer.version + 1) % 2;
  end;

  -- answer, and renumber the channel's later requests
  answer := pipe[ANSWER_LAG];
  if answer.valid then
    if answer.source < CHANNELS then
      owner := answer.source;
      if !owned_by(answer, owner) then
        error "answer on another channel's port";
      end;
      if answer.position != 0 then
        error "answer out of channel order";
      end;
      if outstanding[owner] = 0 then
        error "answer without a request";
      end;
      outstanding[owner] := outstanding[owner] - 1;
      for age: age_t do
        if age < ANSWER_LAG then
          if owned_by(pipe[age], owner) then
            pipe[age].position := pipe[age].position - 1;
          end;
        end;
      end;
      if owned_by(issued, owner) then
        issued.position := issued.position - 1;
      elsif buffer[owner].full then
        buffer[owner].position := buffer[owner].position - 1;
      end;
    end;
  end;

  -- shift the pipeline
  for age := ANSWER_LAG to 2 by -1 do
    pipe[age] := pipe[age - 1];
  end;
  pipe[1] := issued;

  -- retire the granted source
  if found then
    last := grant;
    if grant < CHANNELS then
      clear_buffer(buffer[grant]);
    elsif grant = COMMAND then
      command_valid := false;
      undefine command_stream;
      command_busy := true;
    else
      next_visit := next_visit + 1;
    end;
  end;

  -- signal command and visit done at write-back
  if owned_by(writer, COMMAND) then
    command_busy := false;
  elsif owned_by(writer, SWEEP) then
    if writer.stream = STREAMS - 1 then
      if watched = SWEEP & wait > TICK_PERIOD then
        error "sweep overrun: the sweep ended after the next tick";
      end;
      sweep_busy := false;
      undefine next_visit;
    end;
  end;

  -- accept requests on ready channels
  for channel: channel_t do
    if !was_requesting[channel] & choice[channel] != REQUEST_STREAMS then
      buffer[channel].full := true;
      buffer[channel].stream := choice[channel];
      buffer[channel].position := outstanding[channel];
      outstanding[channel] := outstanding[channel] + 1;
    end;
  end;

  -- accept a command while none is pending or in flight
  if command != REQUEST_STREAMS & !command_valid & !command_busy then
    command_valid := true;
    command_stream := command;
  end;

  -- start a sweep at the tick
  if tick then
    sweep_busy := true;
    next_visit := 0;
  end;

  -- count the cycles the watched source has waited, or the sweep has run
  if watched = SWEEP then
    if !sweep_busy then
      undefine wait;
    elsif tick then
      wait := 1;
    elsif wait <= TICK_PERIOD then
      wait := wait + 1;
    end;
  elsif !requesting(watched) then
    undefine wait;
  elsif !was_requesting[watched] | owned_by(issued, watched) then
    wait := 0;
  elsif wait <= WAIT_BOUND then
    wait := wait + 1;
  end;

  phase := 1 - phase;
end;
end;

invariant "every request is buffered, in flight or answered"
  forall channel: channel_t do
    outstanding[channel] = (buffer[channel].full ? 1 : 0) + operations_of(channel)
  end;

invariant "no source waits longer than the bound"
  watched = SWEEP | isundefined(wait) | wait <= WAIT_BOUND;

invariant "at most one answer every second cycle"
  !(pipe[ANSWER_LAG].valid & pipe[ANSWER_LAG - 1].valid);
