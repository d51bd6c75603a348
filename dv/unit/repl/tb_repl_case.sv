module tb_repl_case #(
    parameter int WAYS = 8,
    parameter int RANDOM_VECTORS = 20000,
    parameter int DOMAIN_STEPS = 4000
) (
    input  int   seed,
    input  logic start,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int WAY_W = $clog2(WAYS);

  logic [ WAYS-1:0] mask;
  logic [ WAYS-1:0] valid;
  logic [ WAYS-1:0] own;
  logic [ WAYS-1:0] plru;
  logic             victim_valid;
  logic [WAY_W-1:0] victim_way;
  logic             touch_valid;
  logic [WAY_W-1:0] touch_way;
  logic [ WAYS-1:0] plru_next;

  gcr_repl #(
      .L2_WAYS(WAYS)
  ) dut (
      .mask        (mask),
      .valid       (valid),
      .own         (own),
      .plru        (plru),
      .victim_valid(victim_valid),
      .victim_way  (victim_way),
      .touch_valid (touch_valid),
      .touch_way   (touch_way),
      .plru_next   (plru_next)
  );

  // reference: the mask's ways as an ordered list, split recursively
  typedef int way_list_t[$];

  function automatic way_list_t ways_of(logic [WAYS-1:0] bits);
    way_list_t list;
    for (int w = 0; w < WAYS; w++) if (bits[w]) list.push_back(w);
    return list;
  endfunction

  function automatic bit any_in(way_list_t list, logic [WAYS-1:0] bits);
    foreach (list[i]) if (bits[list[i]]) return 1'b1;
    return 1'b0;
  endfunction

  // walk from the root: the node bit at the last way of the left half points right when set
  function automatic int ref_pick(way_list_t list, logic [WAYS-1:0] state, logic [WAYS-1:0] cand);
    way_list_t left;
    way_list_t right;
    int left_count;
    if (list.size() == 1) return list[0];
    left_count = (list.size() + 1) / 2;
    left = list[0:left_count-1];
    right = list[left_count:$];
    if ((state[left[$]] && any_in(right, cand)) || !any_in(left, cand)) begin
      return ref_pick(right, state, cand);
    end
    return ref_pick(left, state, cand);
  endfunction

  function automatic logic [WAYS-1:0] ref_touch(way_list_t list, logic [WAYS-1:0] state, int way);
    way_list_t left;
    way_list_t right;
    int left_count;
    if (list.size() <= 1) return state;
    left_count = (list.size() + 1) / 2;
    left = list[0:left_count-1];
    right = list[left_count:$];
    if (way inside {left}) begin
      state[left[$]] = 1'b1;
      return ref_touch(left, state, way);
    end
    state[left[$]] = 1'b0;
    return ref_touch(right, state, way);
  endfunction

  function automatic void ref_victim(input logic [WAYS-1:0] m, input logic [WAYS-1:0] v,
                                     input logic [WAYS-1:0] o, input logic [WAYS-1:0] state,
                                     output bit found, output int way);
    logic [WAYS-1:0] cand = m & (~v | o);
    found = (cand != '0);
    way   = 0;
    for (int w = WAYS - 1; w >= 0; w--) if (m[w] && !v[w]) way = w;
    if (found && (m & ~v) == '0) way = ref_pick(ways_of(m), state, m & o);
  endfunction

  function automatic logic [WAYS-1:0] random_bits();
    logic [WAYS-1:0] bits = '0;
    for (int w = 0; w < WAYS; w++) bits[w] = $urandom_range(0, 1);
    return bits;
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("repl %0d ways: %s (mask %b valid %b own %b plru %b touch %0b/%0d)", WAYS, what, mask,
           valid, own, plru, touch_valid, touch_way);
  endtask

  // one evaluation against the reference, with the candidate check
  task automatic check_vector();
    bit              exp_found;
    int              exp_way;
    logic [WAYS-1:0] exp_next;
    logic [WAYS-1:0] cand;
    #1;
    checks++;
    cand = mask & (~valid | own);
    ref_victim(mask, valid, own, plru, exp_found, exp_way);
    if (touch_valid && mask[touch_way]) exp_next = ref_touch(ways_of(mask), plru, touch_way);
    else exp_next = plru;

    // the victim is always a candidate
    assert (!victim_valid || cand[victim_way])
    else fail("victim is not a candidate");
    assert (victim_valid == (cand != '0))
    else fail("victim_valid wrong");
    if (exp_found && victim_way !== WAY_W'(exp_way)) begin
      fail($sformatf("victim %0d, expected %0d", victim_way, exp_way));
    end
    if (plru_next !== exp_next) fail($sformatf("plru_next %b, expected %b", plru_next, exp_next));
    if (((plru_next ^ plru) & ~mask) != '0) fail("plru_next changed a bit outside the mask");
  endtask

  task automatic drive(input logic [WAYS-1:0] m, input logic [WAYS-1:0] v, input logic [WAYS-1:0] o,
                       input logic [WAYS-1:0] p, input logic t_valid, input int t_way);
    mask = m;
    valid = v;
    own = o;
    plru = p;
    touch_valid = t_valid;
    touch_way = WAY_W'(t_way);
    check_vector();
  endtask

  // exhaustive when small enough: the victim over every mask, valid, own and plru, and the
  // touch over every mask, plru and way (the touch does not depend on valid or own)
  task automatic run_exhaustive();
    for (int m = 0; m < (1 << WAYS); m++)
      for (int v = 0; v < (1 << WAYS); v++)
        for (int o = 0; o < (1 << WAYS); o++)
          for (int p = 0; p < (1 << WAYS); p++) begin
            drive(WAYS'(m), WAYS'(v), WAYS'(o), WAYS'(p), 1'b0, 0);
          end
    for (int m = 0; m < (1 << WAYS); m++)
      for (int p = 0; p < (1 << WAYS); p++)
        for (int t = 0; t < WAYS; t++) begin
          drive(WAYS'(m), random_bits(), random_bits(), WAYS'(p), 1'b1, t);
        end
  endtask

  // all mask ways valid and own: only the tree decides
  task automatic run_full_masks();
    for (int m = 1; m < (1 << WAYS); m += (WAYS > 8) ? 37 : 1)
      for (int p = 0; p < 64; p++) begin
        logic [WAYS-1:0] state = random_bits();
        drive(WAYS'(m), '1, '1, state, 1'b1, $urandom_range(0, WAYS - 1));
      end
  endtask

  task automatic run_random();
    for (int i = 0; i < RANDOM_VECTORS; i++) begin
      logic [WAYS-1:0] m = random_bits();
      logic [WAYS-1:0] v = random_bits() | random_bits();
      logic [WAYS-1:0] o = random_bits();
      if (i % 4 == 0) m = '1;
      if (i % 3 == 0) v = '1;
      drive(m, v, o, random_bits(), $urandom_range(0, 3) != 0, $urandom_range(0, WAYS - 1));
    end
  endtask

  // PLRU behaviour without the reference: touching the victim each time visits every way
  // of the domain within 2^depth fills, and never picks the way touched last
  task automatic run_sweep();
    for (int i = 0; i < 200; i++) begin
      logic [WAYS-1:0] m = random_bits();
      logic [WAYS-1:0] state = random_bits();
      logic [WAYS-1:0] seen = '0;
      int k = $countones(m);
      int depth = (k > 1) ? $clog2(k) : 0;
      int last = -1;
      if (k == 0) continue;
      for (int step = 0; step < (1 << depth); step++) begin
        drive(m, '1, '1, state, 1'b0, 0);
        if (!victim_valid) fail("no victim with a full own mask");
        if (k > 1 && int'(victim_way) == last) fail("victim is the way touched last");
        seen[victim_way] = 1'b1;
        last = victim_way;
        drive(m, '1, '1, state, 1'b1, victim_way);
        state = plru_next;
      end
      if (seen != m) fail($sformatf("sweep over mask %b saw only %b", m, seen));
    end
  endtask

  // disjoint masks: an access by one domain never moves another domain's victim
  task automatic run_domains();
    localparam int MAX_DOMAINS = 4;
    for (int trial = 0; trial < DOMAIN_STEPS / 100; trial++) begin
      logic [WAYS-1:0] dom_mask                                 [MAX_DOMAINS];
      int              owner                                    [       WAYS];
      logic [WAYS-1:0] state = random_bits();
      logic [WAYS-1:0] vbits = '0;
      int              domains = $urandom_range(2, MAX_DOMAINS);

      // partition the ways, some left to no domain
      for (int d = 0; d < MAX_DOMAINS; d++) dom_mask[d] = '0;
      for (int w = 0; w < WAYS; w++) begin
        int d = $urandom_range(0, domains);
        if (d < domains) dom_mask[d][w] = 1'b1;
        owner[w] = -1;
      end

      for (int step = 0; step < 100; step++) begin
        int              d = $urandom_range(0, domains - 1);
        bit              fill = $urandom_range(0, 1);
        bit              before_valid                       [MAX_DOMAINS];
        int              before_way                         [MAX_DOMAINS];
        logic [WAYS-1:0] own_bits;
        logic [WAYS-1:0] touched;

        // victims of every domain before
        for (int e = 0; e < domains; e++) begin
          for (int w = 0; w < WAYS; w++) own_bits[w] = (owner[w] == e);
          drive(dom_mask[e], vbits, own_bits, state, 1'b0, 0);
          before_valid[e] = victim_valid;
          before_way[e]   = victim_way;
        end

        // access by d: a fill at its victim, or a hit on one of its valid ways
        for (int w = 0; w < WAYS; w++) own_bits[w] = (owner[w] == d);
        drive(dom_mask[d], vbits, own_bits, state, 1'b0, 0);
        if (fill && victim_valid) begin
          int way = victim_way;
          drive(dom_mask[d], vbits, own_bits, state, 1'b1, way);
          vbits[way] = 1'b1;
          owner[way] = d;
          state = plru_next;
        end else if ((own_bits & vbits & dom_mask[d]) != '0) begin
          int way;
          do way = $urandom_range(0, WAYS - 1); while (!(own_bits[way] && vbits[way]));
          drive(dom_mask[d], vbits, own_bits, state, 1'b1, way);
          state = plru_next;
        end

        // occasional invalidation of one of d's ways (a fence or flush)
        if ($urandom_range(0, 15) == 0) begin
          for (int w = 0; w < WAYS; w++)
          if (owner[w] == d && $urandom_range(0, 1)) begin
            vbits[w] = 1'b0;
            owner[w] = -1;
          end
        end

        // every other domain's victim is unchanged
        for (int e = 0; e < domains; e++) begin
          if (e == d) continue;
          for (int w = 0; w < WAYS; w++) own_bits[w] = (owner[w] == e);
          drive(dom_mask[e], vbits, own_bits, state, 1'b0, 0);
          if (victim_valid != before_valid[e] || (victim_valid && victim_way != before_way[e])) begin
            fail($sformatf(
                 "domain %0d access moved domain %0d victim %0d -> %0d",
                 d,
                 e,
                 before_way[e],
                 victim_way
                 ));
          end
        end
      end
    end
  endtask

  initial begin
    int unsigned dummy;
    errors = 0;
    checks = 0;
    done = 1'b0;
    mask = '0;
    valid = '0;
    own = '0;
    plru = '0;
    touch_valid = 1'b0;
    touch_way = '0;
    wait (start);
    dummy = $urandom(seed * 131 + WAYS);
    if (WAYS <= 5) run_exhaustive();
    run_full_masks();
    run_random();
    run_sweep();
    run_domains();
    done = 1'b1;
  end

endmodule
