`include "gcr_defs.vh"

module gcr_top_cov #(
    parameter NCORES = 8
) (
    input wire clk,
    input wire rst,

    input wire [             NCORES-1:0] s_xlat_valid,
    input wire [             NCORES-1:0] s_xlat_ready,
    input wire [  NCORES*`GCR_TAG_W-1:0] s_xlat_tag,
    input wire [   NCORES*`GCR_VA_W-1:0] s_xlat_va,
    input wire [ NCORES*`GCR_PRIV_W-1:0] s_xlat_priv,
    input wire [             NCORES-1:0] s_xlat_virt,
    input wire [ NCORES*`GCR_ASID_W-1:0] s_xlat_asid,
    input wire [ NCORES*`GCR_VMID_W-1:0] s_xlat_vmid,
    input wire [  NCORES*`GCR_DOM_W-1:0] s_xlat_domain,
    input wire [ NCORES*`GCR_MODE_W-1:0] s_xlat_satp_mode,
    input wire [  NCORES*`GCR_PPN_W-1:0] s_xlat_satp_ppn,
    input wire [ NCORES*`GCR_MODE_W-1:0] s_xlat_hgatp_mode,
    input wire [  NCORES*`GCR_PPN_W-1:0] s_xlat_hgatp_ppn,
    input wire [             NCORES-1:0] s_xlat_rsp_valid,
    input wire [             NCORES-1:0] s_xlat_rsp_ready,
    input wire [  NCORES*`GCR_TAG_W-1:0] s_xlat_rsp_tag,
    input wire [             NCORES-1:0] s_xlat_rsp_fault,
    input wire [             NCORES-1:0] s_xlat_rsp_implicit_write,

    input wire [    NCORES-1:0] s_fence_valid,
    input wire [    NCORES-1:0] s_fence_ready,
    input wire [  NCORES*2-1:0] s_fence_type,
    input wire [    NCORES-1:0] s_fence_addr_valid,
    input wire [    NCORES-1:0] s_fence_asid_valid,
    input wire [    NCORES-1:0] s_fence_vmid_valid,
    input wire [    NCORES-1:0] s_fence_domain_only,
    input wire [    NCORES-1:0] s_fence_done_valid,
    input wire [    NCORES-1:0] s_fence_done_ready,

    input wire s_apb_psel,
    input wire s_apb_penable,

    input wire       m_axi_awvalid,
    input wire       m_axi_awready,
    input wire       m_axi_bvalid,
    input wire       m_axi_bready,
    input wire [1:0] m_axi_bresp,

    // fence slots and the fills that each bank wrote past a matching slot's fill check
    input wire [              NCORES*`GCR_FENCE_SLOTS-1:0] slot_running,
    input wire [              NCORES*`GCR_FENCE_SLOTS-1:0] slot_drained,
    input wire [              NCORES*`GCR_FENCE_SLOTS-1:0] fence_active,
    input wire [     2*NCORES*NCORES*`GCR_FENCE_SLOTS-1:0] fence_drain,
    input wire [`GCR_NBANKS*NCORES*`GCR_FENCE_SLOTS-1:0] bank_fill_unchecked
);

  // a request of the pair answered this many cycles after acceptance went past its L1
  localparam int MISS_LATENCY = 7;

  wire [NCORES-1:0] accept = s_xlat_valid & s_xlat_ready;
  wire [NCORES-1:0] answer = s_xlat_rsp_valid & s_xlat_rsp_ready;
  wire [NCORES-1:0] fence_accept = s_fence_valid & s_fence_ready;
  wire [NCORES-1:0] fence_taken = s_fence_done_valid & s_fence_done_ready;

  // checker state starts known, so that no cover fires before the first reset
  logic rst_last_reg;
  logic [15:0] in_flight_reg;
  logic [NCORES-1:0] fence_open_reg;

  initial begin
    rst_last_reg   = 1'b1;
    in_flight_reg  = '0;
    fence_open_reg = '0;
  end

  int accepted;
  int answered;

  always_comb begin
    accepted = 0;
    answered = 0;
    for (int c = 0; c < NCORES; c++) begin
      accepted += int'(accept[c]);
      answered += int'(answer[c]);
    end
  end

  always @(posedge clk) begin
    rst_last_reg <= rst;
    if (rst) begin
      in_flight_reg  <= '0;
      fence_open_reg <= '0;
    end else begin
      in_flight_reg  <= in_flight_reg + 16'(accepted) - 16'(answered);
      fence_open_reg <= (fence_open_reg | fence_accept) & ~fence_taken;
    end
  end

  wire reset_rises = rst && !rst_last_reg;
  wire first_cycle = !rst && rst_last_reg;

  // reset in mid-traffic
  c_reset_requests_in_flight :
  cover property (@(posedge clk) reset_rises && in_flight_reg != 16'd0);

  c_reset_fence_outstanding :
  cover property (@(posedge clk) reset_rises && fence_open_reg != '0);

  c_reset_apb_access :
  cover property (@(posedge clk) reset_rises && s_apb_psel);

  // first cycle after reset
  c_first_cycle_request :
  cover property (@(posedge clk) first_cycle && accept != '0);

  c_first_cycle_fence :
  cover property (@(posedge clk) first_cycle && fence_accept != '0);

  c_first_cycle_apb_setup :
  cover property (@(posedge clk) first_cycle && s_apb_psel && !s_apb_penable);

  // fence type by filters: index {type, addr_valid, asid_valid, vmid_valid, domain_only}
  logic [63:0] fence_kind;

  always_comb begin
    fence_kind = '0;
    for (int c = 0; c < NCORES; c++) begin
      if (fence_accept[c]) begin
        fence_kind[{
          s_fence_type[2*c+:2],
          s_fence_addr_valid[c],
          s_fence_asid_valid[c],
          s_fence_vmid_valid[c],
          s_fence_domain_only[c]
        }] = 1'b1;
      end
    end
  end

  // one point per type and filter set; generate copies would share one count
  `define GCR_COVER_FENCE(name, index) \
    name : cover property (@(posedge clk) disable iff (rst) fence_kind[index]);

  `GCR_COVER_FENCE(c_sfence_noaddr_noasid_novmid_all, 0)
  `GCR_COVER_FENCE(c_sfence_noaddr_noasid_novmid_own, 1)
  `GCR_COVER_FENCE(c_sfence_noaddr_noasid_vmid_all, 2)
  `GCR_COVER_FENCE(c_sfence_noaddr_noasid_vmid_own, 3)
  `GCR_COVER_FENCE(c_sfence_noaddr_asid_novmid_all, 4)
  `GCR_COVER_FENCE(c_sfence_noaddr_asid_novmid_own, 5)
  `GCR_COVER_FENCE(c_sfence_noaddr_asid_vmid_all, 6)
  `GCR_COVER_FENCE(c_sfence_noaddr_asid_vmid_own, 7)
  `GCR_COVER_FENCE(c_sfence_addr_noasid_novmid_all, 8)
  `GCR_COVER_FENCE(c_sfence_addr_noasid_novmid_own, 9)
  `GCR_COVER_FENCE(c_sfence_addr_noasid_vmid_all, 10)
  `GCR_COVER_FENCE(c_sfence_addr_noasid_vmid_own, 11)
  `GCR_COVER_FENCE(c_sfence_addr_asid_novmid_all, 12)
  `GCR_COVER_FENCE(c_sfence_addr_asid_novmid_own, 13)
  `GCR_COVER_FENCE(c_sfence_addr_asid_vmid_all, 14)
  `GCR_COVER_FENCE(c_sfence_addr_asid_vmid_own, 15)

  `GCR_COVER_FENCE(c_hfence_vvma_noaddr_noasid_novmid_all, 16)
  `GCR_COVER_FENCE(c_hfence_vvma_noaddr_noasid_novmid_own, 17)
  `GCR_COVER_FENCE(c_hfence_vvma_noaddr_noasid_vmid_all, 18)
  `GCR_COVER_FENCE(c_hfence_vvma_noaddr_noasid_vmid_own, 19)
  `GCR_COVER_FENCE(c_hfence_vvma_noaddr_asid_novmid_all, 20)
  `GCR_COVER_FENCE(c_hfence_vvma_noaddr_asid_novmid_own, 21)
  `GCR_COVER_FENCE(c_hfence_vvma_noaddr_asid_vmid_all, 22)
  `GCR_COVER_FENCE(c_hfence_vvma_noaddr_asid_vmid_own, 23)
  `GCR_COVER_FENCE(c_hfence_vvma_addr_noasid_novmid_all, 24)
  `GCR_COVER_FENCE(c_hfence_vvma_addr_noasid_novmid_own, 25)
  `GCR_COVER_FENCE(c_hfence_vvma_addr_noasid_vmid_all, 26)
  `GCR_COVER_FENCE(c_hfence_vvma_addr_noasid_vmid_own, 27)
  `GCR_COVER_FENCE(c_hfence_vvma_addr_asid_novmid_all, 28)
  `GCR_COVER_FENCE(c_hfence_vvma_addr_asid_novmid_own, 29)
  `GCR_COVER_FENCE(c_hfence_vvma_addr_asid_vmid_all, 30)
  `GCR_COVER_FENCE(c_hfence_vvma_addr_asid_vmid_own, 31)

  `GCR_COVER_FENCE(c_hfence_gvma_noaddr_noasid_novmid_all, 32)
  `GCR_COVER_FENCE(c_hfence_gvma_noaddr_noasid_novmid_own, 33)
  `GCR_COVER_FENCE(c_hfence_gvma_noaddr_noasid_vmid_all, 34)
  `GCR_COVER_FENCE(c_hfence_gvma_noaddr_noasid_vmid_own, 35)
  `GCR_COVER_FENCE(c_hfence_gvma_noaddr_asid_novmid_all, 36)
  `GCR_COVER_FENCE(c_hfence_gvma_noaddr_asid_novmid_own, 37)
  `GCR_COVER_FENCE(c_hfence_gvma_noaddr_asid_vmid_all, 38)
  `GCR_COVER_FENCE(c_hfence_gvma_noaddr_asid_vmid_own, 39)
  `GCR_COVER_FENCE(c_hfence_gvma_addr_noasid_novmid_all, 40)
  `GCR_COVER_FENCE(c_hfence_gvma_addr_noasid_novmid_own, 41)
  `GCR_COVER_FENCE(c_hfence_gvma_addr_noasid_vmid_all, 42)
  `GCR_COVER_FENCE(c_hfence_gvma_addr_noasid_vmid_own, 43)
  `GCR_COVER_FENCE(c_hfence_gvma_addr_asid_novmid_all, 44)
  `GCR_COVER_FENCE(c_hfence_gvma_addr_asid_novmid_own, 45)
  `GCR_COVER_FENCE(c_hfence_gvma_addr_asid_vmid_all, 46)
  `GCR_COVER_FENCE(c_hfence_gvma_addr_asid_vmid_own, 47)

  `undef GCR_COVER_FENCE

  c_fence_type_reserved :
  cover property (@(posedge clk) disable iff (rst) fence_kind[63:48] != '0);

  // two cores on one page under one context in one cycle, both past their L1
  function automatic logic same_page(int a, int b);
    return s_xlat_va[`GCR_VA_W*a+12+:`GCR_VA_W-12] == s_xlat_va[`GCR_VA_W*b+12+:`GCR_VA_W-12]
      && s_xlat_virt[a] == s_xlat_virt[b]
      && s_xlat_asid[`GCR_ASID_W*a+:`GCR_ASID_W] == s_xlat_asid[`GCR_ASID_W*b+:`GCR_ASID_W]
      && s_xlat_vmid[`GCR_VMID_W*a+:`GCR_VMID_W] == s_xlat_vmid[`GCR_VMID_W*b+:`GCR_VMID_W]
      && s_xlat_domain[`GCR_DOM_W*a+:`GCR_DOM_W] == s_xlat_domain[`GCR_DOM_W*b+:`GCR_DOM_W]
      && s_xlat_satp_mode[`GCR_MODE_W*a+:`GCR_MODE_W]
        == s_xlat_satp_mode[`GCR_MODE_W*b+:`GCR_MODE_W]
      && s_xlat_satp_ppn[`GCR_PPN_W*a+:`GCR_PPN_W] == s_xlat_satp_ppn[`GCR_PPN_W*b+:`GCR_PPN_W]
      && s_xlat_hgatp_mode[`GCR_MODE_W*a+:`GCR_MODE_W]
        == s_xlat_hgatp_mode[`GCR_MODE_W*b+:`GCR_MODE_W]
      && s_xlat_hgatp_ppn[`GCR_PPN_W*a+:`GCR_PPN_W] == s_xlat_hgatp_ppn[`GCR_PPN_W*b+:`GCR_PPN_W]
      && s_xlat_priv[`GCR_PRIV_W*a+:`GCR_PRIV_W] != `GCR_PRIV_M;
  endfunction

  logic pair_found;
  int pair_first;
  int pair_second;

  always_comb begin
    pair_found  = 1'b0;
    pair_first  = 0;
    pair_second = 0;
    for (int a = 0; a < NCORES; a++) begin
      for (int b = a + 1; b < NCORES; b++) begin
        if (!pair_found && accept[a] && accept[b] && same_page(a, b)) begin
          pair_found  = 1'b1;
          pair_first  = a;
          pair_second = b;
        end
      end
    end
  end

  // one pair followed at a time, to its two answers
  logic pair_open_reg;
  logic [1:0] pair_answered_reg;
  logic [1:0] pair_late_reg;
  logic [15:0] pair_age_reg;
  int pair_core_reg[2];
  logic [`GCR_TAG_W-1:0] pair_tag_reg[2];
  logic pair_missed;

  initial pair_open_reg = 1'b0;

  always_comb begin
    pair_missed = 1'b0;
    if (pair_open_reg) begin
      pair_missed = 1'b1;
      for (int n = 0; n < 2; n++) begin
        if (!pair_answered_reg[n]) begin
          pair_missed = pair_missed && answer[pair_core_reg[n]]
            && s_xlat_rsp_tag[`GCR_TAG_W*pair_core_reg[n]+:`GCR_TAG_W] == pair_tag_reg[n]
            && pair_age_reg >= 16'(MISS_LATENCY);
        end else begin
          pair_missed = pair_missed && pair_late_reg[n];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pair_open_reg <= 1'b0;
    end else if (!pair_open_reg) begin
      if (pair_found) begin
        pair_open_reg     <= 1'b1;
        pair_answered_reg <= '0;
        pair_late_reg     <= '0;
        pair_age_reg      <= 16'd1;
        pair_core_reg[0]  <= pair_first;
        pair_core_reg[1]  <= pair_second;
        pair_tag_reg[0]   <= s_xlat_tag[`GCR_TAG_W*pair_first+:`GCR_TAG_W];
        pair_tag_reg[1]   <= s_xlat_tag[`GCR_TAG_W*pair_second+:`GCR_TAG_W];
      end
    end else begin
      pair_age_reg <= pair_age_reg + 16'd1;
      for (int n = 0; n < 2; n++) begin
        if (!pair_answered_reg[n] && answer[pair_core_reg[n]]
            && s_xlat_rsp_tag[`GCR_TAG_W*pair_core_reg[n]+:`GCR_TAG_W] == pair_tag_reg[n]) begin
          pair_answered_reg[n] <= 1'b1;
          pair_late_reg[n]     <= pair_age_reg >= 16'(MISS_LATENCY);
        end
      end
      if (pair_answered_reg == 2'b11 || pair_missed || pair_age_reg == 16'hffff) begin
        pair_open_reg <= 1'b0;
      end
    end
  end

  c_same_page_same_cycle_miss :
  cover property (@(posedge clk) disable iff (rst) pair_missed);

  // a/d writes: landed, monitor lost, met by a fence, and the implicit-write fault
  wire write_taken = m_axi_awvalid && m_axi_awready;
  wire write_answered = m_axi_bvalid && m_axi_bready;
  logic [3:0] writes_open_reg;

  initial writes_open_reg = '0;

  always @(posedge clk) begin
    if (rst) begin
      writes_open_reg <= '0;
    end else begin
      writes_open_reg <= writes_open_reg + 4'(write_taken) - 4'(write_answered);
    end
  end

  c_ad_write_landed :
  cover property (@(posedge clk) disable iff (rst)
    write_answered && m_axi_bresp == `GCR_RESP_EXOKAY);

  c_ad_write_monitor_lost :
  cover property (@(posedge clk) disable iff (rst)
    write_answered && m_axi_bresp == `GCR_RESP_OKAY);

  c_fence_meets_ad_write :
  cover property (@(posedge clk) disable iff (rst)
    fence_accept != '0 && writes_open_reg != 4'd0);

  c_implicit_write_fault :
  cover property (@(posedge clk) disable iff (rst)
    (answer & s_xlat_rsp_fault & s_xlat_rsp_implicit_write) != '0);

  // a fill that a slot's filter matches is written after the slot's fill check ended, while
  // the slot still waits for a held response that it marked
  localparam int SLOTS = NCORES * `GCR_FENCE_SLOTS;

  logic [SLOTS-1:0] drain_high;
  logic [SLOTS-1:0] unchecked;

  always_comb begin
    drain_high = '0;
    unchecked  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int l = 0; l < 2 * NCORES; l++) drain_high[s] |= fence_drain[l*SLOTS+s];
      for (int b = 0; b < `GCR_NBANKS; b++) unchecked[s] |= bank_fill_unchecked[b*SLOTS+s];
    end
  end

  wire [SLOTS-1:0] waits_on_drain = slot_running & ~fence_active & ~slot_drained & drain_high;

  c_fill_after_window :
  cover property (@(posedge clk) disable iff (rst) (unchecked & waits_on_drain) != '0);

endmodule

bind gcr_top gcr_top_cov #(
    .NCORES(NCORES)
) u_top_cov (
    .clk                      (clk),
    .rst                      (rst),
    .s_xlat_valid             (s_xlat_valid),
    .s_xlat_ready             (s_xlat_ready),
    .s_xlat_tag               (s_xlat_tag),
    .s_xlat_va                (s_xlat_va),
    .s_xlat_priv              (s_xlat_priv),
    .s_xlat_virt              (s_xlat_virt),
    .s_xlat_asid              (s_xlat_asid),
    .s_xlat_vmid              (s_xlat_vmid),
    .s_xlat_domain            (s_xlat_domain),
    .s_xlat_satp_mode         (s_xlat_satp_mode),
    .s_xlat_satp_ppn          (s_xlat_satp_ppn),
    .s_xlat_hgatp_mode        (s_xlat_hgatp_mode),
    .s_xlat_hgatp_ppn         (s_xlat_hgatp_ppn),
    .s_xlat_rsp_valid         (s_xlat_rsp_valid),
    .s_xlat_rsp_ready         (s_xlat_rsp_ready),
    .s_xlat_rsp_tag           (s_xlat_rsp_tag),
    .s_xlat_rsp_fault         (s_xlat_rsp_fault),
    .s_xlat_rsp_implicit_write(s_xlat_rsp_implicit_write),
    .s_fence_valid            (s_fence_valid),
    .s_fence_ready            (s_fence_ready),
    .s_fence_type             (s_fence_type),
    .s_fence_addr_valid       (s_fence_addr_valid),
    .s_fence_asid_valid       (s_fence_asid_valid),
    .s_fence_vmid_valid       (s_fence_vmid_valid),
    .s_fence_domain_only      (s_fence_domain_only),
    .s_fence_done_valid       (s_fence_done_valid),
    .s_fence_done_ready       (s_fence_done_ready),
    .s_apb_psel               (s_apb_psel),
    .s_apb_penable            (s_apb_penable),
    .m_axi_awvalid            (m_axi_awvalid),
    .m_axi_awready            (m_axi_awready),
    .m_axi_bvalid             (m_axi_bvalid),
    .m_axi_bready             (m_axi_bready),
    .m_axi_bresp              (m_axi_bresp),
    .slot_running             (u_sdn.running),
    .slot_drained             (u_sdn.drained_reg),
    .fence_active             (fence_active),
    .fence_drain              (fence_drain),
    .bank_fill_unchecked      ({u_l2tlb.g_bank[3].u_bank.u_l2bank_cov.fill_unchecked,
                                u_l2tlb.g_bank[2].u_bank.u_l2bank_cov.fill_unchecked,
                                u_l2tlb.g_bank[1].u_bank.u_l2bank_cov.fill_unchecked,
                                u_l2tlb.g_bank[0].u_bank.u_l2bank_cov.fill_unchecked})
);
