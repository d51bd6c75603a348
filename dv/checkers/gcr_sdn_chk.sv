`include "gcr_defs.vh"

module gcr_sdn_chk #(
    parameter int NCORES   = 8,
    parameter int NDOMAINS = 16,
    parameter int SET_W    = 6
) (
    input logic clk,
    input logic rst,

    // fence ports
    input logic [             NCORES-1:0] s_fence_valid,
    input logic [             NCORES-1:0] s_fence_ready,
    input logic [           NCORES*2-1:0] s_fence_type,
    input logic [  NCORES*`GCR_VA_W-1:0] s_fence_addr,
    input logic [             NCORES-1:0] s_fence_addr_valid,
    input logic [NCORES*`GCR_ASID_W-1:0] s_fence_asid,
    input logic [             NCORES-1:0] s_fence_asid_valid,
    input logic [NCORES*`GCR_VMID_W-1:0] s_fence_vmid,
    input logic [             NCORES-1:0] s_fence_vmid_valid,
    input logic [ NCORES*`GCR_DOM_W-1:0] s_fence_domain,
    input logic [             NCORES-1:0] s_fence_domain_only,
    input logic [             NCORES-1:0] s_fence_done_valid,
    input logic [             NCORES-1:0] s_fence_done_ready,

    // holds and drain
    input logic [2*NCORES-1:0] fence_hold,
    input logic                walk_hold,
    input logic [`GCR_NBANKS-1:0] mop_starve,
    input logic [`GCR_NBANKS-1:0] mop_valid,
    input logic [`GCR_NBANKS-1:0] mop_ready,
    input logic [2*NCORES-1:0] fence_drain,
    input logic                walk_write_wait,

    // domain flushes
    input logic                  dflush_valid,
    input logic                  dflush_ready,
    input logic [  NDOMAINS-1:0] dflush_domains,
    input logic                  switch_valid,
    input logic                  switch_ready,
    input logic [`GCR_DOM_W-1:0] switch_domain,

    // broadcast, work left per slot and events
    input logic              flush_fence_valid,
    input logic              flush_domain_valid,
    input logic [NCORES-1:0] slot_busy,
    input logic [NCORES-1:0] stat_fence
);

  wire [NCORES-1:0] accepted = s_fence_valid & s_fence_ready;
  wire [NCORES-1:0] done_taken = s_fence_done_valid & s_fence_done_ready;

  // per core: fence outstanding, its broadcast seen, and the drain seen low
  // two or more cycles after that broadcast
  logic [NCORES-1:0] outstanding_reg;
  logic [NCORES-1:0] pending_reg;
  logic [NCORES*2-1:0] age_reg;
  logic [NCORES-1:0] drained_reg;
  logic [NCORES-1:0] broadcast;
  int waiting;

  // broadcasts go out one a cycle, oldest first and in core order within a cycle
  always_comb begin
    broadcast = '0;
    waiting = 0;
    for (int c = 0; c < NCORES; c++) begin
      if (pending_reg[c] && waiting == 0) broadcast[c] = 1'b1;
      if (pending_reg[c]) waiting++;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding_reg <= '0;
      pending_reg <= '0;
      age_reg <= '0;
      drained_reg <= '0;
    end else begin
      outstanding_reg <= (outstanding_reg & ~done_taken) | accepted;
      pending_reg <= (pending_reg & ~(flush_fence_valid ? broadcast : '0)) | accepted;
      for (int c = 0; c < NCORES; c++) begin
        if (accepted[c]) begin
          age_reg[c*2+:2] <= 2'd0;
          drained_reg[c] <= 1'b0;
        end else if (!pending_reg[c] && outstanding_reg[c]) begin
          if (age_reg[c*2+:2] != 2'd3) age_reg[c*2+:2] <= age_reg[c*2+:2] + 2'd1;
          if (age_reg[c*2+:2] >= 2'd1 && fence_drain == '0) drained_reg[c] <= 1'b1;
        end
      end
    end
  end

  // fence request handshake, the environment's side
  for (genvar c = 0; c < NCORES; c++) begin : g_core
    assert property (@(posedge clk) disable iff (rst)
      s_fence_valid[c] && !s_fence_ready[c] |=> s_fence_valid[c] &&
        $stable(s_fence_type[c*2+:2]) && $stable(s_fence_addr[c*`GCR_VA_W+:`GCR_VA_W]) &&
        $stable(s_fence_addr_valid[c]) && $stable(s_fence_asid[c*`GCR_ASID_W+:`GCR_ASID_W]) &&
        $stable(s_fence_asid_valid[c]) && $stable(s_fence_vmid[c*`GCR_VMID_W+:`GCR_VMID_W]) &&
        $stable(s_fence_vmid_valid[c]) && $stable(s_fence_domain[c*`GCR_DOM_W+:`GCR_DOM_W]) &&
        $stable(s_fence_domain_only[c]))
    else $error("sdn: core %0d fence request changed before it was taken", c);

    assert property (@(posedge clk) disable iff (rst)
      s_fence_done_valid[c] && !s_fence_done_ready[c] |=> s_fence_done_valid[c])
    else $error("sdn: core %0d done dropped before it was taken", c);
  end

  assert property (@(posedge clk) rst |-> s_fence_ready == '0 && s_fence_done_valid == '0 &&
      !dflush_ready)
  else $error("sdn: ready or done during reset");

  // one fence outstanding per core, and done only for an outstanding fence
  // whose broadcast has gone out
  assert property (@(posedge clk) disable iff (rst) (s_fence_ready & outstanding_reg) == '0)
  else $error("sdn: fence port ready with a fence outstanding");

  assert property (@(posedge clk) disable iff (rst)
    (s_fence_done_valid & ~(outstanding_reg & ~pending_reg)) == '0)
  else $error("sdn: done without an outstanding fence that was broadcast");

  // no done before its probes and scans are finished, the fills that entered
  // before its broadcast have written, and the held responses have drained
  assert property (@(posedge clk) disable iff (rst) (s_fence_done_valid & slot_busy) == '0)
  else $error("sdn: done while probes or scan reads of the fence remain");

  for (genvar c = 0; c < NCORES; c++) begin : g_done
    assert property (@(posedge clk) disable iff (rst)
      s_fence_done_valid[c] |-> drained_reg[c] && age_reg[c*2+:2] >= 2'd2)
    else $error("sdn: core %0d done before the drain was low two cycles after the broadcast", c);
  end

  // no done after a cycle in which a marked walk still had an a/d write outstanding
  for (genvar c = 0; c < NCORES; c++) begin : g_write_wait
    assert property (@(posedge clk) disable iff (rst)
      s_fence_done_valid[c] && !$past(s_fence_done_valid[c]) |-> !$past(walk_write_wait))
    else $error("sdn: core %0d done raised while an a/d write of a marked walk was outstanding", c);
  end

  // progress holds
  assert property (@(posedge clk) disable iff (rst)
    ((fence_hold != '0) || walk_hold || (mop_starve != '0)) |-> s_fence_ready == '0)
  else $error("sdn: fence port ready during a progress hold");

  // Done within the bound of acceptance, for a fence during which every bank took each op
  // at once, no L1 held a response and no marked walk had a write outstanding. The bound
  // places every probe of every core's fence twice over and adds a scan pass and the
  // pipeline.
  localparam int DONE_BOUND = 2 * NCORES * NDOMAINS + (1 << SET_W) + 8;

  int done_age[NCORES];
  logic [NCORES-1:0] stalled_reg;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NCORES; c++) begin
      if (rst || accepted[c]) begin
        done_age[c] <= 0;
        stalled_reg[c] <= 1'b0;
      end else if (outstanding_reg[c] && !s_fence_done_valid[c]) begin
        done_age[c] <= done_age[c] + 1;
        if ((mop_valid & ~mop_ready) != '0 || fence_drain != '0 || walk_write_wait) begin
          stalled_reg[c] <= 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NCORES; c++) begin : g_bound
    assert property (@(posedge clk) disable iff (rst)
      outstanding_reg[c] && !stalled_reg[c] |-> done_age[c] < DONE_BOUND)
    else $error("sdn: core %0d fence not done within %0d cycles of acceptance", c, DONE_BOUND);
  end

  // broadcast: one a cycle, and the first fence of a quiet cycle goes out next
  assert property (@(posedge clk) disable iff (rst) !(flush_fence_valid && flush_domain_valid))
  else $error("sdn: fence and domain flush broadcast together");

  assert property (@(posedge clk) disable iff (rst)
    (accepted != '0) && (pending_reg == '0) |=> flush_fence_valid)
  else $error("sdn: fence not broadcast in the cycle after acceptance");

  assert property (@(posedge clk) disable iff (rst) flush_fence_valid |-> pending_reg != '0)
  else $error("sdn: fence broadcast with none accepted");

  // domain flush requests and the rekey switch
  assert property (@(posedge clk) disable iff (rst)
    dflush_valid && !dflush_ready |=> dflush_valid && $stable(dflush_domains))
  else $error("sdn: domain flush request changed before it was taken");

  assert property (@(posedge clk) disable iff (rst) switch_ready |-> switch_valid && flush_domain_valid)
  else $error("sdn: rekey switch taken without its domain flush");

  assert property (@(posedge clk) disable iff (rst)
    switch_valid && !switch_ready |=> $stable(switch_domain))
  else $error("sdn: rekey switch domain changed before it was taken");

  // counter events
  assert property (@(posedge clk) disable iff (rst) stat_fence == accepted)
  else $error("sdn: fence event differs from the acceptances");

endmodule

bind gcr_sdn gcr_sdn_chk #(
    .NCORES  (NCORES),
    .NDOMAINS(NDOMAINS),
    .SET_W   (SET_W)
) u_gcr_sdn_chk (
    .clk                (clk),
    .rst                (rst),
    .s_fence_valid      (s_fence_valid),
    .s_fence_ready      (s_fence_ready),
    .s_fence_type       (s_fence_type),
    .s_fence_addr       (s_fence_addr),
    .s_fence_addr_valid (s_fence_addr_valid),
    .s_fence_asid       (s_fence_asid),
    .s_fence_asid_valid (s_fence_asid_valid),
    .s_fence_vmid       (s_fence_vmid),
    .s_fence_vmid_valid (s_fence_vmid_valid),
    .s_fence_domain     (s_fence_domain),
    .s_fence_domain_only(s_fence_domain_only),
    .s_fence_done_valid (s_fence_done_valid),
    .s_fence_done_ready (s_fence_done_ready),
    .fence_hold         (fence_hold),
    .walk_hold          (walk_hold),
    .mop_starve         (mop_starve),
    .mop_valid          (mop_valid),
    .mop_ready          (mop_ready),
    .fence_drain        (fence_drain),
    .walk_write_wait    (walk_write_wait),
    .dflush_valid       (dflush_valid),
    .dflush_ready       (dflush_ready),
    .dflush_domains     (dflush_domains),
    .switch_valid       (switch_valid),
    .switch_ready       (switch_ready),
    .switch_domain      (switch_domain),
    .flush_fence_valid  (flush_fence_valid),
    .flush_domain_valid (flush_domain_valid),
    .slot_busy          (slot_busy),
    .stat_fence         (stat_fence)
);
