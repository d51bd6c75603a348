`include "gcr_defs.vh"

module gcr_l1tlb_chk #(
  parameter CORE       = 0,
  parameter TLB        = 0,
  parameter L1_ENTRIES = 32,
  parameter NDOMAINS   = 16
) (
  input logic                                clk,
  input logic                                rst,

  // ports
  input logic                                s_req_valid,
  input logic                                s_req_ready,
  input logic [`GCR_XREQ_W-1:0]              s_req,
  input logic                                m_rsp_valid,
  input logic                                m_rsp_ready,
  input logic [`GCR_XRSP_W-1:0]              m_rsp,
  input logic [`GCR_MSHRS-1:0]               m_l2req_valid,
  input logic [`GCR_MSHRS-1:0]               m_l2req_ready,
  input logic [`GCR_MSHRS*`GCR_L2REQ_W-1:0]  m_l2req,
  input logic                                s_l2rsp_valid,
  input logic                                s_l2rsp_mshr,
  // only the retry and walk flags are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [`GCR_L2RSP_W-1:0]             s_l2rsp,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [NDOMAINS*`GCR_QUOTA_W-1:0]    quota,

  // internal state
  input logic [1:0]                          held_count,
  input logic                                held_push,
  input logic                                held_pop,
  input logic [`GCR_MSHRS-1:0]               mshr_busy,
  input logic [`GCR_MSHRS-1:0]               mshr_forced,
  input logic [`GCR_MSHRS-1:0]               mshr_flight,
  input logic [L1_ENTRIES-1:0]               entry_valid,
  input logic [`GCR_VPN_W-1:0]               entry_vpn    [L1_ENTRIES],
  input logic [`GCR_KIND_W-1:0]              entry_kind   [L1_ENTRIES],
  input logic [`GCR_DOM_W-1:0]               entry_domain [L1_ENTRIES],
  input logic [`GCR_ASID_W-1:0]              entry_asid   [L1_ENTRIES],
  input logic [`GCR_VMID_W-1:0]              entry_vmid   [L1_ENTRIES],
  input logic [L1_ENTRIES-1:0]               entry_global,
  input logic [`GCR_SIZE_W-1:0]              entry_size   [L1_ENTRIES],
  input logic [L1_ENTRIES-1:0]               fill_target,
  input logic                                fill_free,
  input logic [`GCR_DOM_W-1:0]               fill_domain
);

  // request handshake, driven by the core side
  req_valid_held: assert property (@(posedge clk) disable iff (rst)
    s_req_valid && !s_req_ready |=> s_req_valid);
  // the index lane is left out because it follows the key table, which can change while a
  // request waits at the port
  req_payload_stable: assert property (@(posedge clk) disable iff (rst)
    s_req_valid && !s_req_ready |=> $stable(s_req));

  // no transfer while in reset
  req_ready_in_reset: assert property (@(posedge clk) rst |-> !s_req_ready);

  // response handshake
  rsp_valid_held: assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && !m_rsp_ready |=> m_rsp_valid);
  rsp_payload_stable: assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && !m_rsp_ready |=> $stable(m_rsp));

  // l2 request handshakes
  for (genvar m = 0; m < `GCR_MSHRS; m++) begin : g_l2req
    l2req_valid_held: assert property (@(posedge clk) disable iff (rst)
      m_l2req_valid[m] && !m_l2req_ready[m] |=> m_l2req_valid[m]);
    l2req_payload_stable: assert property (@(posedge clk) disable iff (rst)
      m_l2req_valid[m] && !m_l2req_ready[m] |=>
        $stable(m_l2req[m*`GCR_L2REQ_W+:`GCR_L2REQ_W]));
    // only the source id is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    logic [`GCR_L2REQ_W-1:0] request;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [`GCR_SRC_W-1:0] source;
    assign request = m_l2req[m*`GCR_L2REQ_W+:`GCR_L2REQ_W];
    assign source = request[`GCR_L2REQ_SRC];
    l2req_source: assert property (@(posedge clk) disable iff (rst)
      m_l2req_valid[m] |-> source[`GCR_SRC_MSHR] == m[0] && source[`GCR_SRC_TLB] == TLB[0]
                           && source[`GCR_SRC_CORE] == CORE[3:0]);
  end

  // l2 responses only reach an mshr with a request in flight
  l2rsp_expected: assert property (@(posedge clk) disable iff (rst)
    s_l2rsp_valid |-> mshr_flight[s_l2rsp_mshr]);

  // forced walks are answered by a walk
  forced_walked: assert property (@(posedge clk) disable iff (rst)
    s_l2rsp_valid && mshr_forced[s_l2rsp_mshr] && !s_l2rsp[`GCR_L2RSP_RETRY]
      |-> s_l2rsp[`GCR_L2RSP_WALK]);

  // return buffer and the outstanding limits
  logic [2:0] outstanding;
  assign outstanding = 3'(mshr_busy[0]) + 3'(mshr_busy[1]);

  held_no_overflow: assert property (@(posedge clk) disable iff (rst)
    held_push |-> held_count < 2'd3);
  held_no_underflow: assert property (@(posedge clk) disable iff (rst)
    held_pop |-> held_count != 2'd0);
  outstanding_limit: assert property (@(posedge clk) disable iff (rst)
    outstanding <= 3'd2);
  outstanding_held_limit: assert property (@(posedge clk) disable iff (rst)
    outstanding + 3'(held_count) <= 3'd3);

  // no two valid entries answer one lookup
  function automatic logic overlap(input logic [`GCR_VPN_W-1:0] a, input logic [`GCR_VPN_W-1:0] b,
                                   input logic [`GCR_SIZE_W-1:0] size);
    overlap = ((a[8:0] == b[8:0]) || size >= `GCR_SIZE_2M)
           && ((a[17:9] == b[17:9]) || size >= `GCR_SIZE_1G)
           && ((a[26:18] == b[26:18]) || size == `GCR_SIZE_512G)
           && (a[37:27] == b[37:27]);
  endfunction

  logic duplicate_pair;

  always_comb begin
    duplicate_pair = 1'b0;
    for (int i = 0; i < L1_ENTRIES; i++) begin
      for (int j = i + 1; j < L1_ENTRIES; j++) begin
        if (entry_valid[i] && entry_valid[j]
            && entry_kind[i] == entry_kind[j]
            && entry_domain[i] == entry_domain[j]
            && (entry_kind[i] == `GCR_KIND_S || entry_vmid[i] == entry_vmid[j])
            && (entry_kind[i] == `GCR_KIND_G || entry_global[i] || entry_global[j]
                || entry_asid[i] == entry_asid[j])
            && overlap(entry_vpn[i], entry_vpn[j],
                       entry_size[i] > entry_size[j] ? entry_size[i] : entry_size[j])) begin
          duplicate_pair = 1'b1;
        end
      end
    end
  end

  no_duplicate_entries: assert property (@(posedge clk) disable iff (rst) !duplicate_pair);

  // quota and ownership of fills
  logic [6:0] fill_domain_count;
  logic [`GCR_QUOTA_W-1:0] fill_domain_quota;
  logic fill_evicts_other;

  always_comb begin
    fill_domain_count = '0;
    fill_evicts_other = 1'b0;
    for (int i = 0; i < L1_ENTRIES; i++) begin
      if (entry_valid[i] && entry_domain[i] == fill_domain) begin
        fill_domain_count = fill_domain_count + 7'd1;
      end
      if (fill_target[i] && entry_valid[i] && entry_domain[i] != fill_domain) begin
        fill_evicts_other = 1'b1;
      end
    end
    fill_domain_quota = '0;
    for (int d = 0; d < NDOMAINS; d++) begin
      if (fill_domain == d[`GCR_DOM_W-1:0]) begin
        fill_domain_quota = quota[d*`GCR_QUOTA_W+:`GCR_QUOTA_W];
      end
    end
  end

  fill_one_entry: assert property (@(posedge clk) disable iff (rst)
    $onehot0(fill_target));
  fill_own_victim: assert property (@(posedge clk) disable iff (rst)
    !fill_evicts_other);
  fill_quota_zero: assert property (@(posedge clk) disable iff (rst)
    fill_target != '0 |-> fill_domain_quota != '0);
  fill_under_quota: assert property (@(posedge clk) disable iff (rst)
    fill_target != '0 && fill_free |-> fill_domain_count < fill_domain_quota);
  fill_replace_own: assert property (@(posedge clk) disable iff (rst)
    fill_target != '0 && !fill_free |-> (fill_target & entry_valid) != '0);

  // every accepted tag answered once
  logic [255:0] tag_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      tag_open <= '0;
    end else begin
      if (s_req_valid && s_req_ready) begin
        tag_open[s_req[`GCR_XREQ_TAG]] <= 1'b1;
      end
      if (m_rsp_valid && m_rsp_ready) begin
        tag_open[m_rsp[`GCR_XRSP_TAG]] <= 1'b0;
      end
    end
  end

  tag_unique: assert property (@(posedge clk) disable iff (rst)
    s_req_valid && s_req_ready |-> !tag_open[s_req[`GCR_XREQ_TAG]]);
  tag_answered_once: assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && m_rsp_ready |-> tag_open[m_rsp[`GCR_XRSP_TAG]]);

endmodule

bind gcr_l1tlb gcr_l1tlb_chk #(
  .CORE      (CORE),
  .TLB       (TLB),
  .L1_ENTRIES(L1_ENTRIES),
  .NDOMAINS  (NDOMAINS)
) u_gcr_l1tlb_chk (
  .clk           (clk),
  .rst           (rst),
  .s_req_valid   (s_req_valid),
  .s_req_ready   (s_req_ready),
  .s_req         (s_req),
  .m_rsp_valid   (m_rsp_valid),
  .m_rsp_ready   (m_rsp_ready),
  .m_rsp         (m_rsp),
  .m_l2req_valid (m_l2req_valid),
  .m_l2req_ready (m_l2req_ready),
  .m_l2req       (m_l2req),
  .s_l2rsp_valid (s_l2rsp_valid),
  .s_l2rsp_mshr  (s_l2rsp_mshr),
  .s_l2rsp       (s_l2rsp),
  .quota         (quota),
  .held_count    (held_count_reg),
  .held_push     (rsp_push),
  .held_pop      (held_pop),
  .mshr_busy     (mshr_busy),
  .mshr_forced   (mshr_forced_reg),
  .mshr_flight   ({mshr_state_reg[1] == MSHR_FLIGHT, mshr_state_reg[0] == MSHR_FLIGHT}),
  .entry_valid   (u_cam.valid_reg),
  .entry_vpn     (u_cam.vpn_reg),
  .entry_kind    (u_cam.kind_reg),
  .entry_domain  (u_cam.domain_reg),
  .entry_asid    (u_cam.asid_reg),
  .entry_vmid    (u_cam.vmid_reg),
  .entry_global  (u_cam.global_reg),
  .entry_size    (u_cam.size_reg),
  .fill_target   (u_cam.fill_target),
  .fill_free     (u_cam.use_free),
  .fill_domain   (u_cam.fill_domain)
);
