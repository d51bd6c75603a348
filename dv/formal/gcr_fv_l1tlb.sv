`include "gcr_defs.vh"

module gcr_fv_l1tlb #(
    parameter L1_ENTRIES = 8,
    parameter NDOMAINS   = 2,
    parameter NCORES     = 2
) (
    input wire clk,
    input wire rst,
    input wire s_req_valid,
    input wire [`GCR_XREQ_W-1:0] s_req,
    input wire [`GCR_BANK_W-1:0] s_req_bank,
    input wire [`GCR_SET_W_MAX-1:0] s_req_set,
    input wire [`GCR_KEYGEN_W-1:0] s_req_keygen,
    input wire m_rsp_ready,
    input wire m_rsp_offered,
    input wire [`GCR_MSHRS-1:0] m_l2req_ready,
    input wire s_l2rsp_valid,
    input wire s_l2rsp_mshr,
    input wire [`GCR_L2RSP_W-1:0] s_l2rsp,
    input wire [`GCR_NBANKS-1:0] s_wake_valid,
    input wire [`GCR_NBANKS*`GCR_DOM_W-1:0] s_wake_domain,
    input wire flush_fence_valid,
    input wire [`GCR_FENCE_W-1:0] flush_fence,
    input wire [NCORES*`GCR_FENCE_SLOTS-1:0] flush_slot,
    input wire flush_domain_valid,
    input wire [NDOMAINS-1:0] flush_domains,
    input wire [NDOMAINS*`GCR_QUOTA_W-1:0] quota,
    input wire [NDOMAINS-1:0] ct_enable,
    input wire [NDOMAINS*`GCR_CT_DL_W-1:0] ct_deadline,
    input wire m_rsp_blocked,
    input wire [`GCR_MSHRS-1:0] ct_peer_pending,
    input wire [`GCR_MSHRS*`GCR_CT_DL_W-1:0] ct_peer_remain
);

  localparam MSHRS = `GCR_MSHRS;

  wire s_req_ready;
  wire m_rsp_valid;
  wire [`GCR_XRSP_W-1:0] m_rsp;
  wire [MSHRS-1:0] m_l2req_valid;
  wire [MSHRS*`GCR_L2REQ_W-1:0] m_l2req;
  wire m_rsp_release;
  wire [MSHRS-1:0] ct_pending;
  wire [MSHRS*`GCR_CT_DL_W-1:0] ct_remain;
  wire [NCORES*`GCR_FENCE_SLOTS-1:0] fence_drain;
  wire fence_hold;
  wire fault_valid;
  wire [`GCR_FREC_W-1:0] fault_rec;
  wire overrun_valid;
  wire [`GCR_DOM_W-1:0] overrun_domain;

  gcr_l1tlb #(
      .CORE      (0),
      .TLB       (0),
      .L1_ENTRIES(L1_ENTRIES),
      .NDOMAINS  (NDOMAINS),
      .NCORES    (NCORES)
  ) u_l1 (
      .clk               (clk),
      .rst               (rst),
      .s_req_valid       (s_req_valid),
      .s_req_ready       (s_req_ready),
      .s_req             (s_req),
      .s_req_bank        (s_req_bank),
      .s_req_set         (s_req_set),
      .s_req_keygen      (s_req_keygen),
      .m_rsp_valid       (m_rsp_valid),
      .m_rsp_ready       (m_rsp_ready),
      .m_rsp_offered     (m_rsp_offered),
      .m_rsp             (m_rsp),
      .m_l2req_valid     (m_l2req_valid),
      .m_l2req_ready     (m_l2req_ready),
      .m_l2req           (m_l2req),
      .s_l2rsp_valid     (s_l2rsp_valid),
      .s_l2rsp_mshr      (s_l2rsp_mshr),
      .s_l2rsp           (s_l2rsp),
      .s_wake_valid      (s_wake_valid),
      .s_wake_domain     (s_wake_domain),
      .flush_fence_valid (flush_fence_valid),
      .flush_fence       (flush_fence),
      .flush_slot        (flush_slot),
      .flush_domain_valid(flush_domain_valid),
      .flush_domains     (flush_domains),
      .quota             (quota),
      .ct_enable         (ct_enable),
      .ct_deadline       (ct_deadline),
      .m_rsp_blocked     (m_rsp_blocked),
      .m_rsp_release     (m_rsp_release),
      .ct_peer_pending   (ct_peer_pending),
      .ct_peer_remain    (ct_peer_remain),
      .ct_pending        (ct_pending),
      .ct_remain         (ct_remain),
      .fence_drain       (fence_drain),
      .fence_hold        (fence_hold),
      .fault_valid       (fault_valid),
      .fault_rec         (fault_rec),
      .overrun_valid     (overrun_valid),
      .overrun_domain    (overrun_domain)
  );

  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  // An L2 response answers a request that the MSHR sent and that has no response yet
  // (L2 request and response channels of the interface specification, one response per
  // grant). Grants and responses of the arb follow the MSHR channel handshake.
  reg [MSHRS-1:0] sent;
  integer i;

  always @(posedge clk) begin
    if (rst) begin
      sent <= {MSHRS{1'b0}};
    end else begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (m_l2req_valid[i] && m_l2req_ready[i]) begin
          sent[i] <= 1'b1;
        end else if (s_l2rsp_valid && s_l2rsp_mshr == i) begin
          sent[i] <= 1'b0;
        end
      end
    end
  end

  // the tracker agrees with the mshr states (helper invariant for the induction)
  always @(posedge clk) begin
    if (!first && !rst) begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        assert (sent[i] == (u_l1.mshr_state_reg[i] == 3'd2));
      end
    end
  end

  always @(*) begin
    if (first) begin
      assume (rst);
    end
    if (!rst && s_l2rsp_valid) begin
      assume (sent[s_l2rsp_mshr]);
    end
    // The per-core merge takes only the response it offers at the core port, offers a
    // release in its own cycle unless it holds the other L1's response, and then offers
    // nothing of this L1 (each proved in the arb job). Otherwise the offer is free, so a
    // response passed over for the other L1 is explored.
    if (!rst && m_rsp_valid && m_rsp_ready) begin
      assume (m_rsp_offered);
    end
    if (!rst && m_rsp_valid && m_rsp_release && !m_rsp_blocked) begin
      assume (m_rsp_offered);
    end
    if (!rst && m_rsp_blocked) begin
      assume (!m_rsp_offered);
    end
  end

endmodule
