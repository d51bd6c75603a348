`include "gcr_defs.vh"

module gcr_l2tlb_chk #(
    parameter int NWALKERS = 6,
    parameter int NDOMAINS = 16
) (
    input logic clk,
    input logic rst,

    // walk requests and results
    input logic [            NWALKERS-1:0] m_walk_valid,
    input logic [            NWALKERS-1:0] m_walk_ready,
    input logic [NWALKERS*`GCR_WREQ_W-1:0] m_walk_req,
    input logic [            NWALKERS-1:0] s_wres_valid,
    input logic [            NWALKERS-1:0] s_wres_ready,
    input logic [NWALKERS*`GCR_WRES_W-1:0] s_wres,
    input logic                            flush_fence_valid,

    // fills, superpage writes and walker grants inside
    input logic [                  `GCR_NBANKS-1:0] fill_valid,
    input logic [                  `GCR_NBANKS-1:0] fill_wait,
    input logic [                  `GCR_NBANKS-1:0] sp_wr_valid,
    input logic [                  `GCR_NBANKS-1:0] walk_grant_valid,
    input logic [`GCR_NBANKS*`GCR_MISS_ENTRIES-1:0] walk_queued,

    // drop events of the banks and of the superpage write, and the counter lanes
    input logic [            `GCR_NBANKS-1:0] bank_drop,
    input logic                               sp_wr_full,
    input logic [             `GCR_DOM_W-1:0] sp_wr_domain,
    input logic [            `GCR_NBANKS-1:0] stat_drop,
    input logic [`GCR_NBANKS*`GCR_DOM_W-1:0] stat_drop_domain
);

  localparam int ENTRIES = `GCR_MISS_ENTRIES;
  localparam int SLOTS = `GCR_NBANKS * ENTRIES;

  // A queued entry waits for at most NDOMAINS turns of the domain round robin
  // per grant to its domain, four of those per grant to its bank and eight of
  // those before the entry pointer reaches it.
  localparam int PROGRESS_BOUND = NDOMAINS * SLOTS + 4;

  // handshakes, written on the port slices because the top-level model samples
  // generate-local nets a cycle late in multi-cycle properties
  for (genvar w = 0; w < NWALKERS; w++) begin : g_walker
    assert property (@(posedge clk) disable iff (rst)
      m_walk_valid[w] && !m_walk_ready[w] |=> m_walk_valid[w] && $stable(
        m_walk_req[w*`GCR_WREQ_W+:`GCR_WREQ_W]
    ))
    else $error("l2tlb: walk request %0d dropped or changed before it was taken", w);

    // a fence that marks the walker withdraws its result, which is then never filled
    assert property (@(posedge clk) disable iff (rst)
      s_wres_valid[w] && !s_wres_ready[w] && !flush_fence_valid |=> s_wres_valid[w] && $stable(
        s_wres[w*`GCR_WRES_W+:`GCR_WRES_W]
    ))
    else $error("l2tlb: walk result %0d dropped or changed before it was taken", w);

    assert property (@(posedge clk) disable iff (rst)
      s_wres_valid[w] && !s_wres_ready[w] |=> !s_wres_valid[w] || $stable(
        s_wres[w*`GCR_WRES_W+:`GCR_WRES_W]
    ))
    else $error("l2tlb: walk result %0d changed before it was taken", w);
  end

  // registered outputs are known from the second reset cycle on
  // a checker flop, so it may start from a known value even in runs from a random state
  /* verilator lint_off PROCASSINIT */
  logic rst_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) rst_seen <= rst;

  assert property (@(posedge clk) rst |-> s_wres_ready == '0)
  else $error("l2tlb: walk result taken during reset");

  assert property (@(posedge clk) rst && rst_seen |-> m_walk_valid == '0)
  else $error("l2tlb: walk request during reset");

  assert property (@(posedge clk) disable iff (rst) (s_wres_ready & ~s_wres_valid) == '0)
  else $error("l2tlb: walk result taken without valid");

  // at most one fill enters s1 a cycle, so one superpage write at most
  assert property (@(posedge clk) disable iff (rst) $onehot0(s_wres_ready))
  else $error("l2tlb: more than one walk result taken");

  assert property (@(posedge clk) disable iff (rst) $onehot0(fill_valid))
  else $error("l2tlb: more than one fill entered s1");

  // a bank's wait flag: some walker offers a result addressed to that bank
  // only the bank field of each result is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic result_for_bank(logic [NWALKERS-1:0] valid,
                                           logic [NWALKERS*`GCR_WRES_W-1:0] results, int bank);
    logic [`GCR_WRES_W-1:0] result;
    for (int w = 0; w < NWALKERS; w++) begin
      result = results[w*`GCR_WRES_W+:`GCR_WRES_W];
      if (valid[w] && int'(result[`GCR_WRES_BANK]) == bank) return 1'b1;
    end
    return 1'b0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < `GCR_NBANKS; b++) begin : g_fill_wait
    assert property (@(posedge clk) disable iff (rst)
      fill_wait[b] == result_for_bank(s_wres_valid, s_wres, b))
    else $error("l2tlb: wait flag of bank %0d differs from the walk results offered to it", b);
  end

  assert property (@(posedge clk) disable iff (rst) $onehot0(sp_wr_valid))
  else $error("l2tlb: superpage write collision");

  assert property (@(posedge clk) disable iff (rst) $onehot0(walk_grant_valid))
  else $error("l2tlb: more than one walker grant");

  // every drop reaches a counter lane, the superpage write's with its own domain
  assert property (@(posedge clk) disable iff (rst) $onehot0(bank_drop))
  else $error("l2tlb: more than one bank dropped a fill");

  assert property (@(posedge clk) disable iff (rst)
    $countones(stat_drop) == $countones(bank_drop) + int'(sp_wr_full))
  else $error("l2tlb: a drop event was lost on the counter lanes");

  for (genvar b = 0; b < `GCR_NBANKS; b++) begin : g_drop_lane
    assert property (@(posedge clk) disable iff (rst)
      stat_drop[b] && !bank_drop[b] |-> stat_drop_domain[b*`GCR_DOM_W+:`GCR_DOM_W] == sp_wr_domain)
    else $error("l2tlb: superpage drop counted for another domain on lane %0d", b);
  end

  // progress: a queued entry gets a walker while walkers are free
  logic [NWALKERS-1:0] spare_walkers;
  int                  wait_count    [SLOTS];

  assign spare_walkers = m_walk_ready & ~m_walk_valid;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (rst || !walk_queued[s]) begin
        wait_count[s] <= 0;
      end else if (spare_walkers != '0) begin
        wait_count[s] <= wait_count[s] + 1;
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    assert property (@(posedge clk) disable iff (rst) wait_count[s] <= PROGRESS_BOUND)
    else
      $error(
          "l2tlb: miss entry %0d of bank %0d waited too long for a walker", s % ENTRIES, s / ENTRIES
      );
  end

endmodule

bind gcr_l2tlb gcr_l2tlb_chk #(
    .NWALKERS(NWALKERS),
    .NDOMAINS(NDOMAINS)
) u_gcr_l2tlb_chk (
    .clk             (clk),
    .rst             (rst),
    .m_walk_valid    (m_walk_valid),
    .m_walk_ready    (m_walk_ready),
    .m_walk_req      (m_walk_req),
    .s_wres_valid    (s_wres_valid),
    .s_wres_ready    (s_wres_ready),
    .s_wres          (s_wres),
    .flush_fence_valid(flush_fence_valid),
    .fill_valid      (fill_valid),
    .fill_wait       (fill_wait),
    .sp_wr_valid     (bank_wr_valid),
    .walk_grant_valid(walk_grant_valid),
    .walk_queued     (walk_queued),
    .bank_drop       (bank_drop),
    .sp_wr_full      (sp_wr_full),
    .sp_wr_domain    (sp_wr_domain_reg),
    .stat_drop       (stat_drop),
    .stat_drop_domain(stat_drop_domain)
);
