`include "gcr_defs.vh"

module gcr_csr_cnt_chk #(
    parameter NCORES   = 8,
    parameter NWALKERS = 6,
    parameter NDOMAINS = 16
) (
    input wire                                clk,
    input wire                                rst,
    input wire [             `GCR_NBANKS-1:0] stat_lookup,
    input wire [             `GCR_NBANKS-1:0] stat_hit,
    input wire [             `GCR_NBANKS-1:0] stat_retry,
    input wire [  `GCR_NBANKS*`GCR_DOM_W-1:0] stat_domain,
    input wire [             `GCR_NBANKS-1:0] stat_drop,
    input wire [  `GCR_NBANKS*`GCR_DOM_W-1:0] stat_drop_domain,
    input wire [                NWALKERS-1:0] stat_walk,
    input wire [     NWALKERS*`GCR_DOM_W-1:0] stat_walk_domain,
    input wire                                stat_pte,
    input wire [              `GCR_DOM_W-1:0] stat_pte_domain,
    input wire [                NWALKERS-1:0] stat_adwrite,
    input wire [     NWALKERS*`GCR_DOM_W-1:0] stat_adwrite_domain,
    input wire [                NWALKERS-1:0] stat_adretry,
    input wire [     NWALKERS*`GCR_DOM_W-1:0] stat_adretry_domain,
    input wire [                2*NCORES-1:0] wfault_valid,
    input wire [     2*NCORES*`GCR_DOM_W-1:0] wfault_domain,
    input wire [                2*NCORES-1:0] overrun_valid,
    input wire [     2*NCORES*`GCR_DOM_W-1:0] overrun_domain,
    input wire [                  NCORES-1:0] stat_fence,
    input wire [       NCORES*`GCR_DOM_W-1:0] stat_fence_domain,
    input wire [NDOMAINS*`GCR_NCOUNTERS*32-1:0] count_reg
);

  localparam NCNT = `GCR_NCOUNTERS;
  localparam DOM_W = `GCR_DOM_W;
  localparam NBANKS = `GCR_NBANKS;
  localparam NL1 = 2 * NCORES;
  localparam DELAY = 3;
  // the l1 events reach this unit a cycle after the event itself
  localparam DELAY_L1 = 2;

  // events of each domain and counter, counted here from the ports
  int events[NDOMAINS][NCNT];

  always_comb begin
    for (int d = 0; d < NDOMAINS; d++) begin
      for (int k = 0; k < NCNT; k++) events[d][k] = 0;
      for (int b = 0; b < NBANKS; b++) begin
        if (int'(stat_domain[b*DOM_W+:DOM_W]) == d) begin
          events[d][`GCR_CNT_LOOKUP] += int'(stat_lookup[b]);
          events[d][`GCR_CNT_HIT] += int'(stat_hit[b]);
          events[d][`GCR_CNT_RETRY] += int'(stat_retry[b]);
        end
        if (int'(stat_drop_domain[b*DOM_W+:DOM_W]) == d) begin
          events[d][`GCR_CNT_DROP] += int'(stat_drop[b]);
        end
      end
      for (int w = 0; w < NWALKERS; w++) begin
        if (int'(stat_walk_domain[w*DOM_W+:DOM_W]) == d) begin
          events[d][`GCR_CNT_WALK] += int'(stat_walk[w]);
        end
        if (int'(stat_adwrite_domain[w*DOM_W+:DOM_W]) == d) begin
          events[d][`GCR_CNT_ADWRITE] += int'(stat_adwrite[w]);
        end
        if (int'(stat_adretry_domain[w*DOM_W+:DOM_W]) == d) begin
          events[d][`GCR_CNT_ADRETRY] += int'(stat_adretry[w]);
        end
      end
      if (int'(stat_pte_domain) == d) events[d][`GCR_CNT_PTE] += int'(stat_pte);
      for (int l = 0; l < NL1; l++) begin
        if (int'(wfault_domain[l*DOM_W+:DOM_W]) == d) begin
          events[d][`GCR_CNT_WFAULT] += int'(wfault_valid[l]);
        end
        if (int'(overrun_domain[l*DOM_W+:DOM_W]) == d) begin
          events[d][`GCR_CNT_OVERRUN] += int'(overrun_valid[l]);
        end
      end
      for (int c = 0; c < NCORES; c++) begin
        if (int'(stat_fence_domain[c*DOM_W+:DOM_W]) == d) begin
          events[d][`GCR_CNT_FENCE] += int'(stat_fence[c]);
        end
      end
    end
  end

  // the events of three cycles ago and last cycle's counts
  int          delayed[DELAY][NDOMAINS][NCNT];
  logic [31:0] previous[NDOMAINS][NCNT];
  int          armed;

  always_ff @(posedge clk) begin
    if (rst) begin
      armed <= 0;
    end else if (armed < DELAY) begin
      armed <= armed + 1;
    end
    delayed[0] <= events;
    for (int s = 1; s < DELAY; s++) delayed[s] <= delayed[s-1];
    for (int d = 0; d < NDOMAINS; d++) begin
      for (int k = 0; k < NCNT; k++) previous[d][k] <= count_reg[(d*NCNT+k)*32+:32];
    end
  end

  for (genvar d = 0; d < NDOMAINS; d++) begin : g_domain
    for (genvar k = 0; k < NCNT; k++) begin : g_counter
      localparam int LAG = (k == `GCR_CNT_WFAULT || k == `GCR_CNT_OVERRUN) ? DELAY_L1 : DELAY;

      a_reset_zero :
      assert property (@(posedge clk) rst |=> count_reg[(d*NCNT+k)*32+:32] == 32'd0);

      // a counter moves by exactly the listed events of its domain
      a_count :
      assert property (@(posedge clk) disable iff (rst)
        armed == DELAY |-> count_reg[(d*NCNT+k)*32+:32]
          == previous[d][k] + delayed[LAG-1][d][k]);
    end
  end

endmodule

bind gcr_csr_cnt gcr_csr_cnt_chk #(
    .NCORES  (NCORES),
    .NWALKERS(NWALKERS),
    .NDOMAINS(NDOMAINS)
) u_gcr_csr_cnt_chk (
    .clk                (clk),
    .rst                (rst),
    .stat_lookup        (stat_lookup),
    .stat_hit           (stat_hit),
    .stat_retry         (stat_retry),
    .stat_domain        (stat_domain),
    .stat_drop          (stat_drop),
    .stat_drop_domain   (stat_drop_domain),
    .stat_walk          (stat_walk),
    .stat_walk_domain   (stat_walk_domain),
    .stat_pte           (stat_pte),
    .stat_pte_domain    (stat_pte_domain),
    .stat_adwrite       (stat_adwrite),
    .stat_adwrite_domain(stat_adwrite_domain),
    .stat_adretry       (stat_adretry),
    .stat_adretry_domain(stat_adretry_domain),
    .wfault_valid       (wfault_valid),
    .wfault_domain      (wfault_domain),
    .overrun_valid      (overrun_valid),
    .overrun_domain     (overrun_domain),
    .stat_fence         (stat_fence),
    .stat_fence_domain  (stat_fence_domain),
    .count_reg          (count_reg)
);
