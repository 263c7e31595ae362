// Seeded test choices

  sag_gen_pkg::sag_list_gen seed_gen;

  // Take the directed value on seed 1 and a value from lo to hi on any other
  //
  // Seed 1 keeps every test on its written case, and the other seeds of make regress vary
  // it. Each draw is printed, so a failing seed can be read from its log.
  function automatic int unsigned draw(string what, int unsigned directed, int unsigned lo,
                                       int unsigned hi);
    int unsigned value;
    if (seed_gen == null) seed_gen = new(seed);
    value = (seed == 1) ? directed : seed_gen.pick(lo, hi);
    $display("[%0d] draw %s %0d", u_ptp.cycle, what, value);
    return value;
  endfunction

  // Pick one of a list of values, the first on seed 1
  function automatic int unsigned draw_one(string what, int unsigned values[$]);
    int unsigned value;
    if (seed_gen == null) seed_gen = new(seed);
    value = (seed == 1) ? values[0] : values[seed_gen.pick(0, values.size() - 1)];
    $display("[%0d] draw %s %0d", u_ptp.cycle, what, value);
    return value;
  endfunction
