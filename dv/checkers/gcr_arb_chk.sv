`include "gcr_defs.vh"

module gcr_arb_chk #(
    parameter NCORES   = 8,
    parameter NDOMAINS = 16
) (
    input wire                                clk,
    input wire                                rst,
    input wire [                  NCORES-1:0] s_xlat_valid,
    input wire [                  NCORES-1:0] s_xlat_ready,
    input wire [       NCORES*`GCR_ACC_W-1:0] s_xlat_access,
    input wire [                2*NCORES-1:0] m_l1req_valid,
    input wire [                2*NCORES-1:0] m_l1req_ready,
    input wire [                2*NCORES-1:0] s_l1rsp_valid,
    input wire [                2*NCORES-1:0] s_l1rsp_ready,
    input wire [    2*NCORES*`GCR_XRSP_W-1:0] s_l1rsp,
    input wire [                  NCORES-1:0] m_xlat_rsp_valid,
    input wire [                  NCORES-1:0] m_xlat_rsp_ready,
    input wire [      NCORES*`GCR_XRSP_W-1:0] m_xlat_rsp,
    input wire [                4*NCORES-1:0] s_l2req_valid,
    input wire [                4*NCORES-1:0] s_l2req_ready,
    input wire [   4*NCORES*`GCR_L2REQ_W-1:0] s_l2req,
    input wire [             `GCR_NBANKS-1:0] m_bank_valid,
    input wire [             `GCR_NBANKS-1:0] m_bank_ready,
    input wire [`GCR_NBANKS*`GCR_L2REQ_W-1:0] m_bank_req,
    input wire [             `GCR_NBANKS-1:0] s_bout_valid,
    input wire [`GCR_NBANKS*`GCR_L2RSP_W-1:0] s_bout_rsp,
    input wire [    `GCR_NBANKS*4*NCORES-1:0] s_bout_waiters,
    input wire [    `GCR_NBANKS*4*NCORES-1:0] s_bout_taken,
    input wire [             `GCR_NBANKS-1:0] s_wake_valid,
    input wire [  `GCR_NBANKS*`GCR_DOM_W-1:0] s_wake_domain,
    input wire [             `GCR_NBANKS-1:0] m_wake_valid,
    input wire [  `GCR_NBANKS*`GCR_DOM_W-1:0] m_wake_domain,
    input wire [                2*NCORES-1:0] m_l2rsp_valid,
    input wire [                2*NCORES-1:0] m_l2rsp_mshr,
    input wire [   2*NCORES*`GCR_L2RSP_W-1:0] m_l2rsp,
    input wire [                2*NCORES-1:0] s_l1rsp_release,
    input wire [                2*NCORES-1:0] s_l1rsp_offered,
    input wire [                2*NCORES-1:0] s_l1rsp_blocked
);

  localparam NL1 = 2 * NCORES;
  localparam NREQ = 4 * NCORES;
  localparam NBANKS = `GCR_NBANKS;
  localparam REQ_W = `GCR_L2REQ_W;
  localparam RSP_W = `GCR_L2RSP_W;
  localparam XRSP_W = `GCR_XRSP_W;
  localparam ACC_W = `GCR_ACC_W;
  localparam DOM_W = `GCR_DOM_W;

  // l2 request bits that a fence can raise while the request waits
  function automatic [REQ_W-1:0] detach_mask();
    reg [`GCR_PACC_W-1:0] access;
    access = {`GCR_PACC_W{1'b0}};
    access[`GCR_PACC_DETACH] = 1'b1;
    access[`GCR_PACC_PRIVATE] = 1'b1;
    detach_mask = {REQ_W{1'b0}};
    detach_mask[`GCR_L2REQ_FORCED] = 1'b1;
    detach_mask[`GCR_L2REQ_PACC] = access;
  endfunction

  localparam [REQ_W-1:0] DETACH_BITS = detach_mask();

  // A waiter bit stays in its head until taken. Per l1 the banks are served in turn,
  // at most two bits each, so every bit is taken within eight cycles.
  localparam RETURN_BOUND = 2 * NBANKS - 1;

  // In the top-level model a generate-local net or localparam inside $past or before |=> can
  // resolve to another iteration's copy, so multi-cycle properties read the ports directly and
  // decode fields with functions that take the genvar as an argument.
  // only the bank field is decoded
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [`GCR_BANK_W-1:0] bank_of(input [REQ_W-1:0] req);
    bank_of = req[`GCR_L2REQ_BANK];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic granted_to(input [NREQ-1:0] ready, input [NREQ*REQ_W-1:0] reqs,
                                input integer bank);
    integer index;
    granted_to = 1'b0;
    for (index = 0; index < NREQ; index++) begin
      granted_to = granted_to | (ready[index] && int'(bank_of(reqs[index*REQ_W+:REQ_W])) == bank);
    end
  endfunction

  function automatic taken_for(input [NBANKS*NREQ-1:0] taken, input integer l1);
    integer bank;
    taken_for = 1'b0;
    for (bank = 0; bank < NBANKS; bank++) begin
      taken_for = taken_for | (|taken[bank*NREQ+2*l1+:2]);
    end
  endfunction

  // nothing is accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    rst |-> (s_xlat_ready == '0) && (s_l2req_ready == '0) && (s_bout_taken == '0) &&
            (s_l1rsp_ready == '0) && (m_xlat_rsp_valid == '0));

  // steering
  for (genvar core = 0; core < NCORES; core++) begin : g_core
    wire fetch = s_xlat_access[core*ACC_W+:ACC_W] == `GCR_ACC_FETCH;
    wire [XRSP_W-1:0] rsp_out = m_xlat_rsp[core*XRSP_W+:XRSP_W];

    a_steer_valid :
    assert property (@(posedge clk) disable iff (rst)
      m_l1req_valid[2*core+:2] == (s_xlat_valid[core] ? (fetch ? 2'b01 : 2'b10) : 2'b00));

    a_steer_ready :
    assert property (@(posedge clk) disable iff (rst)
      s_xlat_ready[core] == (fetch ? m_l1req_ready[2*core] : m_l1req_ready[2*core+1]));

    // merge
    a_merge_valid :
    assert property (@(posedge clk) disable iff (rst)
      m_xlat_rsp_valid[core] == |s_l1rsp_valid[2*core+:2]);

    a_merge_one :
    assert property (@(posedge clk) disable iff (rst)
      !(s_l1rsp_ready[2*core] && s_l1rsp_ready[2*core+1]));

    for (genvar tlb = 0; tlb < 2; tlb++) begin : g_tlb
      a_merge_take :
      assert property (@(posedge clk) disable iff (rst)
        s_l1rsp_valid[2*core+tlb] && s_l1rsp_ready[2*core+tlb] |->
          m_xlat_rsp_ready[core] && rsp_out == s_l1rsp[(2*core+tlb)*XRSP_W+:XRSP_W]);

      // an l1 keeps a response that the core port offered and the core did not take
      a_l1rsp_hold :
      assert property (@(posedge clk) disable iff (rst)
        s_l1rsp_offered[2*core+tlb] && !s_l1rsp_ready[2*core+tlb] |=>
          s_l1rsp_valid[2*core+tlb] && $stable(
          s_l1rsp[(2*core+tlb)*XRSP_W+:XRSP_W]
      ));

      // offered: this l1's response is the one on the core port
      a_offered_valid :
      assert property (@(posedge clk) disable iff (rst)
        s_l1rsp_offered[2*core+tlb] |-> s_l1rsp_valid[2*core+tlb]);

      a_offered_shown :
      assert property (@(posedge clk) disable iff (rst)
        s_l1rsp_offered[2*core+tlb] |-> rsp_out == s_l1rsp[(2*core+tlb)*XRSP_W+:XRSP_W]);

      // Ready is steered to one side even when that l1 has nothing, so only a transfer
      // implies the offer.
      a_taken_offered :
      assert property (@(posedge clk) disable iff (rst)
        s_l1rsp_valid[2*core+tlb] && s_l1rsp_ready[2*core+tlb] |-> s_l1rsp_offered[2*core+tlb]);

      a_offer_kept :
      assert property (@(posedge clk) disable iff (rst)
        s_l1rsp_offered[2*core+tlb] && !s_l1rsp_ready[2*core+tlb] |=> s_l1rsp_offered[2*core+tlb]);
    end

    a_offered_one :
    assert property (@(posedge clk) disable iff (rst) $onehot0(s_l1rsp_offered[2*core+:2]));

    a_offered_when_valid :
    assert property (@(posedge clk) disable iff (rst)
      m_xlat_rsp_valid[core] == |s_l1rsp_offered[2*core+:2]);

    // the core port holds exactly while one l1 was offered and not taken
    a_hold_is_offer :
    assert property (@(posedge clk) disable iff (rst)
      (m_xlat_rsp_valid[core] && !m_xlat_rsp_ready[core])
        == |(s_l1rsp_offered[2*core+:2] & ~s_l1rsp_ready[2*core+:2]));

    a_merge_fire :
    assert property (@(posedge clk) disable iff (rst)
      m_xlat_rsp_valid[core] && m_xlat_rsp_ready[core] |-> |(s_l1rsp_valid[2*core+:2] & s_l1rsp_ready[2*core+:2]));

    a_xrsp_hold :
    assert property (@(posedge clk) disable iff (rst)
      m_xlat_rsp_valid[core] && !m_xlat_rsp_ready[core] |=> m_xlat_rsp_valid[core] && $stable(
        m_xlat_rsp[core*XRSP_W+:XRSP_W]
    ));
  end

  // mshr requests
  for (genvar requester = 0; requester < NREQ; requester++) begin : g_requester
    // only the domain and bank fields are read from the request
    /* verilator lint_off UNUSEDSIGNAL */
    wire [REQ_W-1:0] req = s_l2req[requester*REQ_W+:REQ_W];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [`GCR_BANK_W-1:0] req_bank = req[`GCR_L2REQ_BANK];

    a_req_domain :
    assert property (@(posedge clk) disable iff (rst)
      s_l2req_valid[requester] |-> int'(req[`GCR_CTX_DOM]) < NDOMAINS);

    // A waiting request keeps its payload, except that a fence can raise its detach, forced
    // and private bits before the grant. They never fall while it waits.
    a_req_hold :
    assert property (@(posedge clk) disable iff (rst)
      s_l2req_valid[requester] && !s_l2req_ready[requester] |=> s_l2req_valid[requester] && $stable(
        s_l2req[requester*REQ_W+:REQ_W] & ~DETACH_BITS
    ));

    a_req_detach_rises :
    assert property (@(posedge clk) disable iff (rst)
      s_l2req_valid[requester] && !s_l2req_ready[requester] |=>
        ((s_l2req[requester*REQ_W+:REQ_W] & DETACH_BITS)
         | $past(s_l2req[requester*REQ_W+:REQ_W] & DETACH_BITS))
        == (s_l2req[requester*REQ_W+:REQ_W] & DETACH_BITS));

    a_grant_valid :
    assert property (@(posedge clk) disable iff (rst)
      s_l2req_ready[requester] |-> s_l2req_valid[requester]);

    a_grant_room :
    assert property (@(posedge clk) disable iff (rst)
      s_l2req_ready[requester] |-> !m_bank_valid[req_bank] || m_bank_ready[req_bank]);

    a_grant_load :
    assert property (@(posedge clk) disable iff (rst)
      s_l2req_ready[requester] |=> m_bank_valid[bank_of(
        $past(s_l2req[requester*REQ_W+:REQ_W])
    )] && m_bank_req[bank_of(
        $past(s_l2req[requester*REQ_W+:REQ_W])
    )*REQ_W+:REQ_W] == $past(
        s_l2req[requester*REQ_W+:REQ_W]
    ));
  end

  // one grant per bank, bank registers
  for (genvar bank = 0; bank < NBANKS; bank++) begin : g_bank
    wire [ NREQ-1:0] granted;
    // only the bank field is read from the held request
    /* verilator lint_off UNUSEDSIGNAL */
    wire [REQ_W-1:0] held = m_bank_req[bank*REQ_W+:REQ_W];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [ NREQ-1:0] waiters = s_bout_waiters[bank*NREQ+:NREQ];
    wire [ NREQ-1:0] taken = s_bout_taken[bank*NREQ+:NREQ];

    for (genvar requester = 0; requester < NREQ; requester++) begin : g_granted
      assign granted[requester] = s_l2req_ready[requester] && g_requester[requester].req_bank == bank;
    end

    a_grant_one :
    assert property (@(posedge clk) disable iff (rst) $onehot0(granted));

    a_bank_field :
    assert property (@(posedge clk) disable iff (rst)
      m_bank_valid[bank] |-> held[`GCR_L2REQ_BANK] == bank);

    a_bank_hold :
    assert property (@(posedge clk) disable iff (rst)
      m_bank_valid[bank] && !m_bank_ready[bank] |=> m_bank_valid[bank] && $stable(
        m_bank_req[bank*REQ_W+:REQ_W]
    ));

    a_bank_empty :
    assert property (@(posedge clk) disable iff (rst)
      m_bank_valid[bank] && m_bank_ready[bank] && !granted_to(
        s_l2req_ready, s_l2req, bank
    ) |=> !m_bank_valid[bank]);

    // response heads: take only bits that are there, each bit once
    a_taken_present :
    assert property (@(posedge clk) disable iff (rst)
      (taken & ~(waiters & {NREQ{s_bout_valid[bank]}})) == '0);

    for (genvar waiter = 0; waiter < NREQ; waiter++) begin : g_waiter
      a_taken_once :
      assert property (@(posedge clk) disable iff (rst)
        s_bout_taken[bank*NREQ+waiter] |=> !(s_bout_valid[bank] && s_bout_waiters[bank*NREQ+waiter]));

      a_taken_soon :
      assert property (@(posedge clk) disable iff (rst)
        s_bout_valid[bank] && waiters[waiter] |-> ##[0:RETURN_BOUND] taken[waiter]);

      a_taken_delivered :
      assert property (@(posedge clk) disable iff (rst)
        s_bout_taken[bank*NREQ+waiter] |=> m_l2rsp_valid[waiter/2] && m_l2rsp_mshr[waiter/2] == 1'(waiter % 2) &&
          m_l2rsp[(waiter/2)*RSP_W+:RSP_W] == $past(
          s_bout_rsp[bank*RSP_W+:RSP_W]
      ));
    end

    // wake-ups
    a_wake :
    assert property (@(posedge clk) disable iff (rst) ##1 m_wake_valid[bank] == $past(
        s_wake_valid[bank]
    ));

    a_wake_domain :
    assert property (@(posedge clk) disable iff (rst)
      s_wake_valid[bank] |=> m_wake_domain[bank*DOM_W+:DOM_W] == $past(
        s_wake_domain[bank*DOM_W+:DOM_W]
    ));
  end

  // Grant fairness per bank. A domain with a request waiting sees at most NDOMAINS-1 grants
  // to other domains before one of its own, and a waiting MSHR at most NREQ-1 grants to
  // other MSHRs of its domain. Requests are held until granted, so a count only restarts
  // at a grant.
  localparam FAIR_W = 8;

  for (genvar bank = 0; bank < NBANKS; bank++) begin : g_fair
    logic [NREQ-1:0] member;
    logic [NREQ-1:0] granted;
    logic [NREQ*DOM_W-1:0] domains;

    for (genvar requester = 0; requester < NREQ; requester++) begin : g_member
      // only the domain and bank fields are read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [REQ_W-1:0] req = s_l2req[requester*REQ_W+:REQ_W];
      /* verilator lint_on UNUSEDSIGNAL */

      assign member[requester] = s_l2req_valid[requester] && int'(bank_of(req)) == bank;
      assign granted[requester] = member[requester] && s_l2req_ready[requester];
      assign domains[requester*DOM_W+:DOM_W] = req[`GCR_CTX_DOM];
    end

    for (genvar domain = 0; domain < NDOMAINS; domain++) begin : g_domain
      logic [NREQ-1:0] own;
      logic [FAIR_W-1:0] passed;

      for (genvar requester = 0; requester < NREQ; requester++) begin : g_own
        assign own[requester] = member[requester] && int'(domains[requester*DOM_W+:DOM_W]) == domain;
      end

      always_ff @(posedge clk) begin
        if (rst || own == '0 || (granted & own) != '0) begin
          passed <= '0;
        end else if (granted != '0) begin
          passed <= passed + 1'b1;
        end
      end

      a_domain_fair :
      assert property (@(posedge clk) disable iff (rst) int'(passed) <= NDOMAINS - 1);
    end

    for (genvar requester = 0; requester < NREQ; requester++) begin : g_mshr
      logic [NREQ-1:0] same;
      logic [FAIR_W-1:0] passed;

      for (genvar other = 0; other < NREQ; other++) begin : g_same
        assign same[other] = member[other] &&
            domains[other*DOM_W+:DOM_W] == domains[requester*DOM_W+:DOM_W];
      end

      always_ff @(posedge clk) begin
        if (rst || !member[requester] || granted[requester]) begin
          passed <= '0;
        end else if ((granted & same) != '0) begin
          passed <= passed + 1'b1;
        end
      end

      a_mshr_fair :
      assert property (@(posedge clk) disable iff (rst) int'(passed) <= NREQ - 1);
    end
  end

  // at most one response per l1 and cycle, and only for a taken bit
  for (genvar l1 = 0; l1 < NL1; l1++) begin : g_l1
    wire [2*NBANKS-1:0] l1_taken;

    for (genvar bank = 0; bank < NBANKS; bank++) begin : g_from_bank
      assign l1_taken[2*bank+:2] = s_bout_taken[bank*NREQ+2*l1+:2];
    end

    a_one_per_l1 :
    assert property (@(posedge clk) disable iff (rst) $onehot0(l1_taken));

    a_no_spurious :
    assert property (@(posedge clk) disable iff (rst)
      !taken_for(s_bout_taken, l1) |=> !m_l2rsp_valid[l1]);
  end

  // constant-time releases at the per-core merge
  for (genvar core = 0; core < NCORES; core++) begin : g_release
    wire [XRSP_W-1:0] rsp_out = m_xlat_rsp[core*XRSP_W+:XRSP_W];

    a_release_alone :
    assert property (@(posedge clk) disable iff (rst)
      !(&(s_l1rsp_valid[2*core+:2] & s_l1rsp_release[2*core+:2])));

    a_blocked_after_hold :
    assert property (@(posedge clk) disable iff (rst)
      m_xlat_rsp_valid[core] && !m_xlat_rsp_ready[core] |=> $onehot(s_l1rsp_blocked[2*core+:2]));

    a_blocked_only_after_hold :
    assert property (@(posedge clk) disable iff (rst)
      !(m_xlat_rsp_valid[core] && !m_xlat_rsp_ready[core]) |=> s_l1rsp_blocked[2*core+:2] == 2'b00);

    for (genvar tlb = 0; tlb < 2; tlb++) begin : g_tlb
      a_release_shown :
      assert property (@(posedge clk) disable iff (rst)
        s_l1rsp_valid[2*core+tlb] && s_l1rsp_release[2*core+tlb] && !s_l1rsp_blocked[2*core+tlb] |->
          rsp_out == s_l1rsp[(2*core+tlb)*XRSP_W+:XRSP_W]);

      a_blocked_not_shown :
      assert property (@(posedge clk) disable iff (rst)
        s_l1rsp_blocked[2*core+tlb] |-> !s_l1rsp_ready[2*core+tlb] && !s_l1rsp_offered[2*core+tlb]);

      a_release_offered :
      assert property (@(posedge clk) disable iff (rst)
        s_l1rsp_valid[2*core+tlb] && s_l1rsp_release[2*core+tlb] && !s_l1rsp_blocked[2*core+tlb] |->
          s_l1rsp_offered[2*core+tlb]);

      // blocked: the other l1 of the core was offered and not taken in the cycle before
      a_blocked_by_other :
      assert property (@(posedge clk) disable iff (rst)
        ##1 s_l1rsp_blocked[2*core+tlb] == $past(
          s_l1rsp_offered[2*core+1-tlb] && !s_l1rsp_ready[2*core+1-tlb]
      ));
    end
  end

endmodule

bind gcr_arb gcr_arb_chk #(
    .NCORES  (NCORES),
    .NDOMAINS(NDOMAINS)
) u_gcr_arb_chk (
    .clk             (clk),
    .rst             (rst),
    .s_xlat_valid    (s_xlat_valid),
    .s_xlat_ready    (s_xlat_ready),
    .s_xlat_access   (s_xlat_access),
    .m_l1req_valid   (m_l1req_valid),
    .m_l1req_ready   (m_l1req_ready),
    .s_l1rsp_valid   (s_l1rsp_valid),
    .s_l1rsp_ready   (s_l1rsp_ready),
    .s_l1rsp         (s_l1rsp),
    .m_xlat_rsp_valid(m_xlat_rsp_valid),
    .m_xlat_rsp_ready(m_xlat_rsp_ready),
    .m_xlat_rsp      (m_xlat_rsp),
    .s_l2req_valid   (s_l2req_valid),
    .s_l2req_ready   (s_l2req_ready),
    .s_l2req         (s_l2req),
    .m_bank_valid    (m_bank_valid),
    .m_bank_ready    (m_bank_ready),
    .m_bank_req      (m_bank_req),
    .s_bout_valid    (s_bout_valid),
    .s_bout_rsp      (s_bout_rsp),
    .s_bout_waiters  (s_bout_waiters),
    .s_bout_taken    (s_bout_taken),
    .s_wake_valid    (s_wake_valid),
    .s_wake_domain   (s_wake_domain),
    .m_wake_valid    (m_wake_valid),
    .m_wake_domain   (m_wake_domain),
    .m_l2rsp_valid   (m_l2rsp_valid),
    .m_l2rsp_mshr    (m_l2rsp_mshr),
    .m_l2rsp         (m_l2rsp),
    .s_l1rsp_release (s_l1rsp_release),
    .s_l1rsp_offered (s_l1rsp_offered),
    .s_l1rsp_blocked (s_l1rsp_blocked)
);
