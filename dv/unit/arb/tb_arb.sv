`include "gcr_defs.vh"

// one parameter point of the interconnect with models of the l1s, the cores and the banks
module arb_env #(
    parameter int NCORES   = 2,
    parameter int NDOMAINS = 2,
    parameter int ENV_ID   = 0
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int          errors
);

  localparam int NL1 = 2 * NCORES;
  localparam int NREQ = 4 * NCORES;
  localparam int NBANKS = `GCR_NBANKS;
  localparam int REQ_W = `GCR_L2REQ_W;
  localparam int RSP_W = `GCR_L2RSP_W;
  localparam int XRSP_W = `GCR_XRSP_W;
  localparam int ACC_W = `GCR_ACC_W;
  localparam int DOM_W = `GCR_DOM_W;
  localparam int MAX_REPORTS = 20;
  localparam int REUSE_GAP = 4;
  localparam int RETURN_BOUND = 8;

  // dut ports
  logic                     rst;
  logic [       NCORES-1:0] s_xlat_valid;
  logic [       NCORES-1:0] s_xlat_ready;
  logic [ NCORES*ACC_W-1:0] s_xlat_access;
  logic [          NL1-1:0] m_l1req_valid;
  logic [          NL1-1:0] m_l1req_ready;
  logic [          NL1-1:0] s_l1rsp_valid;
  logic [          NL1-1:0] s_l1rsp_ready;
  logic [   NL1*XRSP_W-1:0] s_l1rsp;
  logic [          NL1-1:0] s_l1rsp_release;
  logic [          NL1-1:0] s_l1rsp_offered;
  logic [          NL1-1:0] s_l1rsp_blocked;
  logic [       NCORES-1:0] m_xlat_rsp_valid;
  logic [       NCORES-1:0] m_xlat_rsp_ready;
  logic [NCORES*XRSP_W-1:0] m_xlat_rsp;
  logic [         NREQ-1:0] s_l2req_valid;
  logic [         NREQ-1:0] s_l2req_ready;
  logic [   NREQ*REQ_W-1:0] s_l2req;
  logic [       NBANKS-1:0] m_bank_valid;
  logic [       NBANKS-1:0] m_bank_ready;
  logic [ NBANKS*REQ_W-1:0] m_bank_req;
  logic [       NBANKS-1:0] s_bout_valid;
  logic [ NBANKS*RSP_W-1:0] s_bout_rsp;
  logic [  NBANKS*NREQ-1:0] s_bout_waiters;
  logic [  NBANKS*NREQ-1:0] s_bout_taken;
  logic [       NBANKS-1:0] s_wake_valid;
  logic [ NBANKS*DOM_W-1:0] s_wake_domain;
  logic [       NBANKS-1:0] m_wake_valid;
  logic [ NBANKS*DOM_W-1:0] m_wake_domain;
  logic [          NL1-1:0] m_l2rsp_valid;
  logic [          NL1-1:0] m_l2rsp_mshr;
  logic [    NL1*RSP_W-1:0] m_l2rsp;

  gcr_arb #(
      .NCORES  (NCORES),
      .NDOMAINS(NDOMAINS)
  ) u_dut (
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
      .s_l1rsp_release (s_l1rsp_release),
      .s_l1rsp_offered (s_l1rsp_offered),
      .s_l1rsp_blocked (s_l1rsp_blocked),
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
      .m_l2rsp         (m_l2rsp)
  );

  // traffic settings, changed per phase (percent)
  int               req_rate;
  int               hot_domain_rate;
  int               hot_bank_rate;
  int               bank_ready_rate;
  int               head_rate;
  int               core_ready_rate;
  int               l1rsp_rate;
  int               wake_rate;
  logic             quiet;

  // mshr models
  logic             req_pending     [  NREQ];
  logic [REQ_W-1:0] req_data        [  NREQ];
  int               req_cooldown    [  NREQ];
  int               req_waited      [  NREQ];
  int               next_id;
  bit               live_ids        [int];
  bit               granted_ids     [int];

  // bank input register model
  logic             bank_full       [NBANKS];
  logic [REQ_W-1:0] bank_held       [NBANKS];
  int               domain_waited   [NBANKS] [NDOMAINS];

  // bank output queues
  typedef struct packed {
    logic [RSP_W-1:0] rsp;
    logic [NREQ-1:0]  waiters;
  } head_t;
  head_t                    bank_q                 [NBANKS] [$];
  logic                     bit_busy               [  NREQ];
  int                       bit_cooldown           [  NREQ];
  int                       bit_age                [  NREQ];

  // l2 responses expected in the next cycle
  logic                     expect_valid           [   NL1];
  logic                     expect_mshr            [   NL1];
  logic  [       RSP_W-1:0] expect_rsp             [   NL1];
  int                       follow_bank            [   NL1];

  // l1 response models and core ports
  logic  [      XRSP_W-1:0] l1_q                   [   NL1] [$];
  logic                     l1_hold                [   NL1];
  int                       l1_waited              [   NL1];
  int                       release_rate;
  // merge model per core: response held on the port, its side, and the turn
  logic                     merge_hold             [NCORES];
  logic                     merge_side             [NCORES];
  logic                     merge_prefer           [NCORES];
  logic                     merge_by_release       [NCORES];
  int                       stat_release_won;
  int                       stat_release_blocked;
  int                       stat_passed_over;
  int                       stat_passed_changed;
  int                       next_xrsp;

  // wake-ups seen in the last cycle
  logic  [      NBANKS-1:0] wake_last_valid;
  logic  [NBANKS*DOM_W-1:0] wake_last_domain;

  // statistics and coverage
  int                       stat_grants;
  int                       stat_taken;
  int                       stat_xrsp;
  int                       stat_max_domain_wait;
  int                       stat_max_mshr_wait;
  int                       stat_both_bits;
  int                       stat_resets;
  int                       stat_first_after_reset;
  int                       stat_contended;
  int                       stat_private;
  int                       stat_retried;
  int                       stat_detached;
  int                       stat_detach_rose;
  int                       stat_rose_granted;
  bit                       req_rose        [  NREQ];
  int                       stat_detached_rsp;
  logic                     rst_last;
  int                       reports;

  task automatic fail(string what);
    errors++;
    if (reports < MAX_REPORTS) begin
      $error("arb env %0d (NCORES %0d NDOMAINS %0d) t=%0t: %s", ENV_ID, NCORES, NDOMAINS, $time,
             what);
    end
    reports++;
  endtask

  function automatic logic [255:0] rand256();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int req_id(logic [REQ_W-1:0] req);
    return int'(req[`GCR_CTX_VPN]);
  endfunction

  function automatic int req_domain(logic [REQ_W-1:0] req);
    return int'(req[`GCR_CTX_DOM]);
  endfunction

  // the access fields and the update retry flag travel whole, and these bits show it
  function automatic bit req_private(logic [REQ_W-1:0] req);
    logic [`GCR_PACC_W-1:0] pacc;
    pacc = req[`GCR_L2REQ_PACC];
    return pacc[`GCR_PACC_PRIVATE];
  endfunction

  function automatic bit req_detached(logic [REQ_W-1:0] req);
    logic [`GCR_PACC_W-1:0] pacc;
    pacc = req[`GCR_L2REQ_PACC];
    return pacc[`GCR_PACC_DETACH];
  endfunction

  // a fence mark raises the detach, forced and private bits of a request waiting for its grant
  function automatic logic [REQ_W-1:0] with_detach(logic [REQ_W-1:0] req);
    logic [`GCR_PACC_W-1:0] pacc;
    pacc = req[`GCR_L2REQ_PACC];
    pacc[`GCR_PACC_DETACH] = 1'b1;
    pacc[`GCR_PACC_PRIVATE] = 1'b1;
    with_detach = req;
    with_detach[`GCR_L2REQ_PACC] = pacc;
    with_detach[`GCR_L2REQ_FORCED] = 1'b1;
  endfunction

  function automatic bit rsp_detached(logic [RSP_W-1:0] rsp);
    return rsp[`GCR_L2RSP_DETACH];
  endfunction

  function automatic bit rsp_retried(logic [RSP_W-1:0] rsp);
    logic [`GCR_XRES_W-1:0] xres;
    xres = rsp[`GCR_L2RSP_XRES];
    return xres[`GCR_XRES_URETRY];
  endfunction

  function automatic int req_bank(logic [REQ_W-1:0] req);
    return int'(req[`GCR_L2REQ_BANK]);
  endfunction

  task automatic clear_models();
    for (int r = 0; r < NREQ; r++) begin
      req_pending[r] = 1'b0;
      req_cooldown[r] = 0;
      req_waited[r] = 0;
      bit_busy[r] = 1'b0;
      bit_cooldown[r] = 0;
      bit_age[r] = 0;
    end
    live_ids.delete();
    granted_ids.delete();
    for (int b = 0; b < NBANKS; b++) begin
      bank_full[b] = 1'b0;
      bank_q[b].delete();
      for (int d = 0; d < NDOMAINS; d++) domain_waited[b][d] = 0;
    end
    for (int l = 0; l < NL1; l++) begin
      expect_valid[l] = 1'b0;
      follow_bank[l]  = -1;
      l1_q[l].delete();
      l1_hold[l]   = 1'b0;
      l1_waited[l] = 0;
    end
    for (int c = 0; c < NCORES; c++) begin
      merge_hold[c]   = 1'b0;
      merge_side[c]   = 1'b0;
      merge_prefer[c] = 1'b0;
      merge_by_release[c] = 1'b0;
    end
  endtask

  // inputs for one cycle
  task automatic drive(logic reset, logic first_after_reset);
    rst = reset;

    // steering, checked combinationally
    for (int c = 0; c < NCORES; c++) begin
      s_xlat_valid[c] = chance(50);
      s_xlat_access[c*ACC_W+:ACC_W] = ACC_W'($urandom);
    end
    m_l1req_ready = NL1'(rand256());

    // l1 responses towards the cores
    for (int l = 0; l < NL1; l++) begin
      if (!quiet && chance(l1rsp_rate / 2) && l1_q[l].size() < 4) begin
        l1_q[l].push_back({XRSP_W'(rand256()) >> 32, 32'(next_xrsp)});
        next_xrsp++;
      end
      // a release flag marks only the first cycle of an offer, and one l1 of a core at a time
      s_l1rsp_release[l] = 1'b0;
      if (!l1_hold[l]) begin
        s_l1rsp_valid[l] = l1_q[l].size() > 0 && chance(l1rsp_rate);
        s_l1rsp_release[l] = chance(release_rate) && !(l % 2 == 1 && s_l1rsp_release[l-1]);
      end
      s_l1rsp[l*XRSP_W+:XRSP_W] = s_l1rsp_valid[l] ? l1_q[l][0] : XRSP_W'(rand256());
    end
    for (int c = 0; c < NCORES; c++) m_xlat_rsp_ready[c] = chance(core_ready_rate);

    // mshr requests
    for (int r = 0; r < NREQ; r++) begin
      if (!req_pending[r] && !quiet && (first_after_reset || (req_cooldown[r] == 0 && chance(
              req_rate
          )))) begin
        logic [REQ_W-1:0] req;
        int bank;
        int domain;
        req = REQ_W'(rand256());
        bank = chance(hot_bank_rate) ? 0 : $urandom % NBANKS;
        domain = chance(hot_domain_rate) ? 0 : $urandom % NDOMAINS;
        req[`GCR_L2REQ_BANK] = bank;
        req[`GCR_CTX_DOM] = domain;
        req[`GCR_L2REQ_SRC] = r;
        req[`GCR_CTX_VPN] = next_id;
        live_ids[next_id] = 1'b1;
        next_id++;
        req_data[r] = req;
        req_pending[r] = 1'b1;
        req_waited[r] = 0;
        req_rose[r] = 1'b0;
      end else if (req_pending[r] && !req_detached(req_data[r]) && chance(2)) begin
        req_data[r] = with_detach(req_data[r]);
        req_rose[r] = 1'b1;
        stat_detach_rose++;
      end
      if (req_cooldown[r] > 0) req_cooldown[r]--;
      s_l2req_valid[r] = req_pending[r];
      s_l2req[r*REQ_W+:REQ_W] = req_pending[r] ? req_data[r] : REQ_W'(rand256());
    end
    for (int b = 0; b < NBANKS; b++) m_bank_ready[b] = chance(bank_ready_rate);

    // bank output heads, waiter bits from mshrs without a response in flight
    for (int b = 0; b < NBANKS; b++) begin
      if (!quiet && (first_after_reset || chance(head_rate)) && bank_q[b].size() < 4) begin
        head_t entry;
        int want;
        entry.rsp = RSP_W'(rand256());
        entry.waiters = '0;
        want = chance(20) ? NREQ : 1 + $urandom % 3;
        for (int k = 0; k < want; k++) begin
          int w;
          w = $urandom % NREQ;
          if (!bit_busy[w] && bit_cooldown[w] == 0) begin
            entry.waiters[w] = 1'b1;
            bit_busy[w] = 1'b1;
            bit_age[w] = 0;
            // often the sibling mshr of the same l1 too
            if (chance(30) && !bit_busy[w^1] && bit_cooldown[w^1] == 0) begin
              entry.waiters[w^1] = 1'b1;
              bit_busy[w^1] = 1'b1;
              bit_age[w^1] = 0;
            end
          end
        end
        if (entry.waiters != '0) bank_q[b].push_back(entry);
      end
      s_bout_valid[b] = bank_q[b].size() > 0;
      s_bout_rsp[b*RSP_W+:RSP_W] = s_bout_valid[b] ? bank_q[b][0].rsp : RSP_W'(rand256());
      s_bout_waiters[b*NREQ+:NREQ] = s_bout_valid[b] ? bank_q[b][0].waiters : NREQ'(rand256());
    end
    for (int w = 0; w < NREQ; w++) if (bit_cooldown[w] > 0) bit_cooldown[w]--;

    // wake-ups
    for (int b = 0; b < NBANKS; b++) begin
      s_wake_valid[b] = chance(wake_rate);
      s_wake_domain[b*DOM_W+:DOM_W] = DOM_W'($urandom);
    end

    // reset with work offered, which must not be taken
    if (reset) begin
      for (int r = 0; r < NREQ; r++) begin
        logic [REQ_W-1:0] req;
        req = REQ_W'(rand256());
        req[`GCR_CTX_DOM] = $urandom % NDOMAINS;
        s_l2req_valid[r] = 1'b1;
        s_l2req[r*REQ_W+:REQ_W] = req;
      end
      s_bout_valid   = '1;
      s_bout_waiters = '1;
      s_l1rsp_valid  = '1;
    end
  endtask

  // checks of the outputs in this cycle, then the models step past the clock edge
  task automatic check_and_advance();
    logic [        NREQ-1:0] grant_in_bank   [NBANKS];
    logic                    take_bank       [NBANKS];
    logic [      NBANKS-1:0] wake_valid_now;
    logic [NBANKS*DOM_W-1:0] wake_domain_now;

    // steering
    for (int c = 0; c < NCORES; c++) begin
      logic fetch;
      fetch = s_xlat_access[c*ACC_W+:ACC_W] == `GCR_ACC_FETCH;
      if (m_l1req_valid[2*c] !== (s_xlat_valid[c] && fetch) || m_l1req_valid[2*c+1] !== (s_xlat_valid[c] && !fetch))
        fail($sformatf("core %0d steering valid %b", c, m_l1req_valid[2*c+:2]));
      if (s_xlat_ready[c] !== (!rst && m_l1req_ready[2*c+(fetch?0 : 1)]))
        fail($sformatf("core %0d ready %b", c, s_xlat_ready[c]));
    end

    if (rst) begin
      if (s_l2req_ready !== '0 || s_bout_taken !== '0 || s_l1rsp_ready !== '0 || m_xlat_rsp_valid !== '0
          || s_l1rsp_offered !== '0)
        fail("work accepted in reset");
    end

    // registered outputs from the last edge
    for (int l = 0; l < NL1; l++) begin
      if (m_l2rsp_valid[l] !== expect_valid[l]) begin
        fail($sformatf("l1 %0d response valid %b, expected %b", l, m_l2rsp_valid[l], expect_valid[l]
             ));
      end else if (expect_valid[l] && (m_l2rsp_mshr[l] !== expect_mshr[l] || m_l2rsp[l*RSP_W+:RSP_W] !== expect_rsp[l])) begin
        fail($sformatf("l1 %0d response mshr %b data mismatch", l, m_l2rsp_mshr[l]));
      end
    end
    for (int b = 0; b < NBANKS; b++) begin
      if (m_bank_valid[b] !== bank_full[b])
        fail($sformatf("bank %0d input valid %b", b, m_bank_valid[b]));
      else if (bank_full[b] && m_bank_req[b*REQ_W+:REQ_W] !== bank_held[b])
        fail($sformatf(
             "bank %0d input register holds id %0d, expected %0d",
             b,
             req_id(
                 m_bank_req[b*REQ_W+:REQ_W]
             ),
             req_id(
                 bank_held[b]
             )
             ));
    end
    if (!rst_last) begin
      if (m_wake_valid !== wake_last_valid)
        fail($sformatf("wake valid %b, expected %b", m_wake_valid, wake_last_valid));
      for (int b = 0; b < NBANKS; b++)
      if (wake_last_valid[b] && m_wake_domain[b*DOM_W+:DOM_W] !== wake_last_domain[b*DOM_W+:DOM_W])
        fail($sformatf("wake domain of bank %0d", b));
    end
    wake_valid_now  = s_wake_valid;
    wake_domain_now = s_wake_domain;

    if (rst) begin
      stat_resets++;
      clear_models();
      wake_last_valid = '0;
      rst_last = 1'b1;
      return;
    end
    if (rst_last) stat_first_after_reset++;
    rst_last = 1'b0;
    wake_last_valid = wake_valid_now;
    wake_last_domain = wake_domain_now;

    // grants: only pending requesters, one per bank, whenever the register can load
    for (int b = 0; b < NBANKS; b++) grant_in_bank[b] = '0;
    for (int r = 0; r < NREQ; r++) begin
      if (s_l2req_ready[r] === 1'b1) begin
        if (!req_pending[r]) fail($sformatf("grant to idle requester %0d", r));
        else grant_in_bank[req_bank(req_data[r])][r] = 1'b1;
      end else if (s_l2req_ready[r] !== 1'b0) begin
        fail($sformatf("requester %0d ready is %b", r, s_l2req_ready[r]));
      end
    end
    for (int b = 0; b < NBANKS; b++) begin
      logic [NDOMAINS-1:0] pending_domains;
      int pending_count;
      int winner;
      int winner_domain;
      pending_domains = '0;
      pending_count   = 0;
      for (int r = 0; r < NREQ; r++) begin
        if (req_pending[r] && req_bank(req_data[r]) == b) begin
          pending_domains[req_domain(req_data[r])] = 1'b1;
          pending_count++;
        end
      end
      if (pending_count > 1) stat_contended++;
      if (!$onehot0(grant_in_bank[b])) fail($sformatf("bank %0d grants %b", b, grant_in_bank[b]));
      take_bank[b] = grant_in_bank[b] != '0;
      if (pending_count > 0 && (!bank_full[b] || m_bank_ready[b]) && !take_bank[b])
        fail($sformatf("bank %0d idle with %0d requests pending", b, pending_count));
      if (take_bank[b] && bank_full[b] && !m_bank_ready[b])
        fail($sformatf("bank %0d loaded while full", b));

      // bank takes its register
      if (bank_full[b] && m_bank_ready[b]) begin
        int id;
        id = req_id(bank_held[b]);
        if (!live_ids.exists(id) || !granted_ids.exists(id))
          fail($sformatf("bank %0d took unknown id %0d", b, id));
        live_ids.delete(id);
        granted_ids.delete(id);
        bank_full[b] = 1'b0;
      end

      winner = -1;
      for (int r = 0; r < NREQ; r++) if (grant_in_bank[b][r]) winner = r;
      if (winner >= 0) begin
        winner_domain = req_domain(req_data[winner]);
        if (granted_ids.exists(req_id(req_data[winner])))
          fail($sformatf("id %0d granted twice", req_id(req_data[winner])));
        granted_ids[req_id(req_data[winner])] = 1'b1;
        bank_full[b] = 1'b1;
        bank_held[b] = req_data[winner];
        stat_grants++;
        if (req_private(req_data[winner])) stat_private++;
        if (req_detached(req_data[winner])) stat_detached++;
        if (req_rose[winner]) stat_rose_granted++;

        // fairness across domains, then across mshrs of one domain
        for (int d = 0; d < NDOMAINS; d++) begin
          if (!pending_domains[d] || d == winner_domain) domain_waited[b][d] = 0;
          else begin
            domain_waited[b][d]++;
            if (domain_waited[b][d] > stat_max_domain_wait)
              stat_max_domain_wait = domain_waited[b][d];
            if (domain_waited[b][d] > NDOMAINS - 1)
              fail($sformatf("bank %0d domain %0d passed over %0d times", b, d, domain_waited[b][d]
                   ));
          end
        end
        for (int r = 0; r < NREQ; r++) begin
          if (req_pending[r] && r != winner && req_bank(
                  req_data[r]
              ) == b && req_domain(
                  req_data[r]
              ) == winner_domain) begin
            req_waited[r]++;
            if (req_waited[r] > stat_max_mshr_wait) stat_max_mshr_wait = req_waited[r];
            if (req_waited[r] > NREQ - 1)
              fail($sformatf("requester %0d passed over %0d times in its domain", r, req_waited[r]
                   ));
          end
        end
        req_pending[winner]  = 1'b0;
        req_cooldown[winner] = chance(50) ? 0 : $urandom % 8;
      end else begin
        for (int d = 0; d < NDOMAINS; d++) if (!pending_domains[d]) domain_waited[b][d] = 0;
      end
    end

    // response return
    for (int l = 0; l < NL1; l++) begin
      int took_bank;
      int took_bit;
      int candidates;
      took_bank  = -1;
      took_bit   = -1;
      candidates = 0;
      for (int b = 0; b < NBANKS; b++) begin
        for (int m = 0; m < 2; m++) begin
          int w;
          w = 2 * l + m;
          if (bank_q[b].size() > 0 && bank_q[b][0].waiters[w]) candidates++;
          if (s_bout_taken[b*NREQ+w] === 1'b1) begin
            if (took_bank >= 0) fail($sformatf("l1 %0d takes two responses in one cycle", l));
            if (bank_q[b].size() == 0 || !bank_q[b][0].waiters[w])
              fail($sformatf("bank %0d bit %0d taken but absent", b, w));
            took_bank = b;
            took_bit  = w;
          end else if (s_bout_taken[b*NREQ+w] !== 1'b0) begin
            fail($sformatf("taken bit %0d of bank %0d is %b", w, b, s_bout_taken[b*NREQ+w]));
          end
        end
      end
      if (candidates > 0 && took_bank < 0)
        fail($sformatf("l1 %0d takes nothing with %0d waiting", l, candidates));
      if (follow_bank[l] >= 0 && took_bank != follow_bank[l])
        fail($sformatf("l1 %0d second bit of bank %0d not delivered next", l, follow_bank[l]));
      follow_bank[l]  = -1;
      expect_valid[l] = took_bank >= 0;
      if (took_bank >= 0 && bank_q[took_bank].size() > 0) begin
        expect_mshr[l] = took_bit % 2;
        expect_rsp[l]  = bank_q[took_bank][0].rsp;
        if (rsp_retried(expect_rsp[l])) stat_retried++;
        if (rsp_detached(expect_rsp[l])) stat_detached_rsp++;
        if (bank_q[took_bank][0].waiters[took_bit^1]) begin
          follow_bank[l] = took_bank;
          stat_both_bits++;
        end
      end
    end
    for (int b = 0; b < NBANKS; b++) begin
      if (bank_q[b].size() > 0) begin
        for (int w = 0; w < NREQ; w++) begin
          if (s_bout_taken[b*NREQ+w] === 1'b1 && bank_q[b][0].waiters[w]) begin
            bank_q[b][0].waiters[w] = 1'b0;
            bit_busy[w] = 1'b0;
            bit_cooldown[w] = REUSE_GAP;
            stat_taken++;
          end
        end
        if (bank_q[b][0].waiters == '0) void'(bank_q[b].pop_front());
      end
    end
    for (int w = 0; w < NREQ; w++) begin
      if (bit_busy[w]) begin
        bit_age[w]++;
        if (bit_age[w] > 4 * RETURN_BOUND * NBANKS)
          fail($sformatf("waiter bit %0d not delivered", w));
      end
    end

    // core response merge
    for (int c = 0; c < NCORES; c++) begin
      logic [1:0] taken_side;
      logic [1:0] valid;
      logic [1:0] releasing;
      logic side;
      logic by_release;
      valid = s_l1rsp_valid[2*c+:2];
      releasing = valid & s_l1rsp_release[2*c+:2];
      // expected choice: the held side, else a release, else the turn
      by_release = merge_hold[c] ? merge_by_release[c] : releasing != 2'b00;
      if (merge_hold[c]) side = merge_side[c];
      else if (releasing != 2'b00) side = releasing[1];
      else if (valid == 2'b11) side = merge_prefer[c];
      else side = valid[1];
      // the l1 whose response the core port shows is told so, the other is passed over
      for (int t = 0; t < 2; t++) begin
        logic offered;
        offered = !rst && valid[t] && side == 1'(t);
        if (s_l1rsp_offered[2*c+t] !== offered)
          fail($sformatf("core %0d l1 %0d offered %b, expected %b", c, 2 * c + t,
                         s_l1rsp_offered[2*c+t], offered));
      end
      if (!rst && valid != 2'b00) begin
        if (m_xlat_rsp[c*XRSP_W+:XRSP_W] !== s_l1rsp[(2*c+int'(side))*XRSP_W+:XRSP_W])
          fail($sformatf("core %0d merge shows l1 %0d's response, expected the other", c, 2 * c + int'(!side)));
        if (releasing != 2'b00 && !merge_hold[c]) stat_release_won++;
        if (releasing != 2'b00 && merge_hold[c] && releasing[merge_side[c]] == 1'b0) stat_release_blocked++;
      end
      if (!rst && (s_l1rsp_blocked[2*c] !== (merge_hold[c] && merge_side[c])
                   || s_l1rsp_blocked[2*c+1] !== (merge_hold[c] && !merge_side[c])))
        fail($sformatf("core %0d blocked flags %b", c, s_l1rsp_blocked[2*c+:2]));
      if (rst) begin
        merge_hold[c] = 1'b0;
        merge_side[c] = 1'b0;
        merge_prefer[c] = 1'b0;
        merge_by_release[c] = 1'b0;
      end else begin
        merge_by_release[c] = by_release;
        if (m_xlat_rsp_valid[c] && m_xlat_rsp_ready[c]) merge_prefer[c] = !side;
        merge_hold[c] = m_xlat_rsp_valid[c] && !m_xlat_rsp_ready[c];
        merge_side[c] = side;
      end
      taken_side = s_l1rsp_ready[2*c+:2] & s_l1rsp_valid[2*c+:2];
      // a response withdrawn after a pass over counts afresh
      for (int t = 0; t < 2; t++) if (!s_l1rsp_valid[2*c+t]) l1_waited[2*c+t] = 0;
      if (m_xlat_rsp_valid[c] !== |s_l1rsp_valid[2*c+:2])
        fail($sformatf("core %0d response valid", c));
      if (m_xlat_rsp_valid[c] && m_xlat_rsp_ready[c]) begin
        if (taken_side != 2'b01 && taken_side != 2'b10)
          fail($sformatf("core %0d merge takes %b", c, taken_side));
        for (int t = 0; t < 2; t++) begin
          int l;
          l = 2 * c + t;
          if (taken_side[t]) begin
            if (m_xlat_rsp[c*XRSP_W+:XRSP_W] !== l1_q[l][0])
              fail($sformatf("core %0d response data from l1 %0d", c, l));
            void'(l1_q[l].pop_front());
            l1_waited[l] = 0;
            stat_xrsp++;
          end else if (s_l1rsp_valid[l] && !by_release) begin
            l1_waited[l]++;
            if (l1_waited[l] > 1) fail($sformatf("l1 %0d response passed over twice", l));
          end
        end
      end else if (taken_side != 2'b00) begin
        fail($sformatf("core %0d l1 response taken without a core handshake", c));
      end
      // An l1 keeps a response offered and not taken. One passed over is kept or chosen
      // again at random, so that valid and the release flag can change under the merge.
      for (int t = 0; t < 2; t++) begin
        int l;
        l = 2 * c + t;
        if (rst || !s_l1rsp_valid[l] || taken_side[t]) begin
          l1_hold[l] = 1'b0;
        end else if (side == 1'(t)) begin
          l1_hold[l] = 1'b1;
        end else begin
          stat_passed_over++;
          l1_hold[l] = chance(50);
          if (!l1_hold[l]) stat_passed_changed++;
        end
      end
    end
  endtask

  task automatic step(logic reset, logic first_after_reset = 1'b0);
    @(negedge clk);
    drive(reset, first_after_reset);
    #1;
    check_and_advance();
  endtask

  task automatic reset_for(int cycles);
    for (int i = 0; i < cycles; i++) step(1'b1);
    step(1'b0, 1'b1);
  endtask

  task automatic traffic(int cycles);
    for (int i = 0; i < cycles; i++) step(1'b0);
  endtask

  initial begin
    int drain;
    void'($urandom(seed * 1000 + ENV_ID));
    done = 1'b0;
    errors = 0;
    reports = 0;
    next_id = 0;
    next_xrsp = 0;
    rst_last = 1'b1;
    wake_last_valid = '0;
    {stat_grants, stat_taken, stat_xrsp, stat_max_domain_wait, stat_max_mshr_wait} = '0;
    {stat_both_bits, stat_resets, stat_first_after_reset, stat_contended} = '0;
    {stat_private, stat_retried, stat_detached, stat_detached_rsp} = '0;
    {stat_detach_rose, stat_rose_granted} = '0;
    {stat_release_won, stat_release_blocked, stat_passed_over, stat_passed_changed} = '0;
    release_rate = 0;
    quiet = 1'b0;
    rst = 1'b1;
    clear_models();

    // moderate traffic
    req_rate = 20;
    hot_domain_rate = 30;
    hot_bank_rate = 20;
    bank_ready_rate = 70;
    head_rate = 30;
    core_ready_rate = 70;
    l1rsp_rate = 60;
    wake_rate = 20;
    reset_for(3);
    traffic(1500);

    // reset in mid-traffic, then saturation with every bank ready
    reset_for(1);
    req_rate = 100;
    bank_ready_rate = 100;
    head_rate = 60;
    core_ready_rate = 40;
    traffic(800);

    // slow banks, one hot bank and domain
    bank_ready_rate = 25;
    hot_bank_rate   = 70;
    hot_domain_rate = 60;
    traffic(800);

    // reset again, then mixed load
    reset_for(2);
    req_rate = 50;
    bank_ready_rate = 60;
    hot_bank_rate = 10;
    hot_domain_rate = 10;
    traffic(1000);

    // constant-time releases among ordinary responses
    release_rate = 15;
    core_ready_rate = 60;
    traffic(1000);
    release_rate = 0;

    // drain
    quiet = 1'b1;
    bank_ready_rate = 100;
    core_ready_rate = 100;
    l1rsp_rate = 100;
    drain = 0;
    while (drain < 2000 && (live_ids.num() > 0 || bank_full.or() || l1_q_total() > 0 || heads_total() > 0)) begin
      step(1'b0);
      drain++;
    end
    traffic(5);
    if (live_ids.num() > 0)
      fail($sformatf("%0d requests never reached their bank", live_ids.num()));
    if (heads_total() > 0) fail($sformatf("%0d responses never delivered", heads_total()));
    if (l1_q_total() > 0) fail($sformatf("%0d core responses never delivered", l1_q_total()));
    if (stat_contended == 0 || stat_both_bits == 0 || stat_first_after_reset < 3 || stat_max_domain_wait == 0 ||
        stat_max_mshr_wait == 0 || stat_release_won == 0 || stat_release_blocked == 0 ||
        stat_passed_over == 0 || stat_passed_changed == 0 ||
        stat_private == 0 || stat_retried == 0 || stat_detached == 0 || stat_detached_rsp == 0 ||
        stat_rose_granted == 0)
      fail("a case was not reached");
    $display(
        "arb env %0d NCORES %0d NDOMAINS %0d: %0d grants (%0d private, %0d detached), %0d waiter bits, %0d core responses, longest domain wait %0d grants, longest mshr wait %0d, %0d double deliveries, %0d update retries, %0d detached responses, %0d granted after their detach rose, %0d errors",
        ENV_ID, NCORES, NDOMAINS, stat_grants, stat_private, stat_detached, stat_taken, stat_xrsp,
        stat_max_domain_wait, stat_max_mshr_wait, stat_both_bits, stat_retried, stat_detached_rsp,
        stat_rose_granted, errors);
    done = 1'b1;
  end

  function automatic int l1_q_total();
    int total;
    total = 0;
    for (int l = 0; l < NL1; l++) total += l1_q[l].size();
    return total;
  endfunction

  function automatic int heads_total();
    int total;
    total = 0;
    for (int b = 0; b < NBANKS; b++) total += bank_q[b].size();
    return total;
  endfunction

endmodule

module tb_arb;

  localparam int NENVS = 9;
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  int unsigned seed;
  logic [NENVS-1:0] done;
  int errors[NENVS];
  int cycles;

  always #5 clk = ~clk;

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
  end

  arb_env #(
      .NCORES  (2),
      .NDOMAINS(2),
      .ENV_ID  (0)
  ) u_env0 (
      .clk(clk),
      .seed(seed),
      .done(done[0]),
      .errors(errors[0])
  );
  arb_env #(
      .NCORES  (2),
      .NDOMAINS(5),
      .ENV_ID  (1)
  ) u_env1 (
      .clk(clk),
      .seed(seed),
      .done(done[1]),
      .errors(errors[1])
  );
  arb_env #(
      .NCORES  (2),
      .NDOMAINS(16),
      .ENV_ID  (2)
  ) u_env2 (
      .clk(clk),
      .seed(seed),
      .done(done[2]),
      .errors(errors[2])
  );
  arb_env #(
      .NCORES  (8),
      .NDOMAINS(2),
      .ENV_ID  (3)
  ) u_env3 (
      .clk(clk),
      .seed(seed),
      .done(done[3]),
      .errors(errors[3])
  );
  arb_env #(
      .NCORES  (8),
      .NDOMAINS(5),
      .ENV_ID  (4)
  ) u_env4 (
      .clk(clk),
      .seed(seed),
      .done(done[4]),
      .errors(errors[4])
  );
  arb_env #(
      .NCORES  (8),
      .NDOMAINS(16),
      .ENV_ID  (5)
  ) u_env5 (
      .clk(clk),
      .seed(seed),
      .done(done[5]),
      .errors(errors[5])
  );
  arb_env #(
      .NCORES  (16),
      .NDOMAINS(2),
      .ENV_ID  (6)
  ) u_env6 (
      .clk(clk),
      .seed(seed),
      .done(done[6]),
      .errors(errors[6])
  );
  arb_env #(
      .NCORES  (16),
      .NDOMAINS(5),
      .ENV_ID  (7)
  ) u_env7 (
      .clk(clk),
      .seed(seed),
      .done(done[7]),
      .errors(errors[7])
  );
  arb_env #(
      .NCORES  (16),
      .NDOMAINS(16),
      .ENV_ID  (8)
  ) u_env8 (
      .clk(clk),
      .seed(seed),
      .done(done[8]),
      .errors(errors[8])
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  initial begin
    int total;
    cycles = 0;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", total);
    $finish;
  end

endmodule
