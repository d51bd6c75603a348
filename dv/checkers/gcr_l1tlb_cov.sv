`include "gcr_defs.vh"

module gcr_l1tlb_cov #(
    parameter L1_ENTRIES = 32,
    parameter NDOMAINS   = 16
) (
    input wire clk,
    input wire rst,

    input wire                   s_req_valid,
    input wire                   s_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_XREQ_W-1:0] s_req,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire [             NDOMAINS-1:0] ct_enable,
    input wire [NDOMAINS*`GCR_CT_DL_W-1:0] ct_deadline,

    input wire [             `GCR_MSHRS-1:0] ct_pending,
    input wire [`GCR_MSHRS*`GCR_CT_DL_W-1:0] ct_remain,
    input wire [             `GCR_MSHRS-1:0] ct_peer_pending,
    input wire [`GCR_MSHRS*`GCR_CT_DL_W-1:0] ct_peer_remain,

    input wire overrun_valid,

    // cam lookups, fills and fences
    input wire                   lookup_valid,
    input wire                   lookup_hit,
    input wire [`GCR_SIZE_W-1:0] lookup_size,
    input wire [ L1_ENTRIES-1:0] fill_target,
    input wire                   fill_replace,
    input wire [`GCR_SIZE_W-1:0] fill_size,
    input wire                   flush_fence_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_FENCE_W-1:0] flush_fence,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  L1_ENTRIES-1:0] fence_match,
    input wire [  L1_ENTRIES-1:0] entry_valid,
    input wire [  `GCR_VPN_W-1:0] entry_vpn   [L1_ENTRIES],
    input wire [ `GCR_KIND_W-1:0] entry_kind  [L1_ENTRIES],
    input wire [ `GCR_SIZE_W-1:0] entry_size  [L1_ENTRIES]
);

  wire [`GCR_DOM_W-1:0] domain = s_req[`GCR_XREQ_DOM];
  wire [`GCR_CT_DL_W-1:0] deadline = ct_deadline[`GCR_CT_DL_W*domain+:`GCR_CT_DL_W];
  localparam int DOMAIN_SEL_W = (NDOMAINS > 1) ? $clog2(NDOMAINS) : 1;
  wire paced = int'(domain) < NDOMAINS && ct_enable[domain[DOMAIN_SEL_W-1:0]];

  // a pending release falls in the cycle now plus its remaining count
  logic collides;
  logic release_next;

  always_comb begin
    collides = 1'b0;
    release_next = 1'b0;
    for (int m = 0; m < `GCR_MSHRS; m++) begin
      collides = collides
        || (ct_pending[m] && ct_remain[`GCR_CT_DL_W*m+:`GCR_CT_DL_W] == deadline)
        || (ct_peer_pending[m] && ct_peer_remain[`GCR_CT_DL_W*m+:`GCR_CT_DL_W] == deadline);
      release_next = release_next
        || (ct_pending[m] && ct_remain[`GCR_CT_DL_W*m+:`GCR_CT_DL_W] == 16'd1)
        || (ct_peer_pending[m] && ct_peer_remain[`GCR_CT_DL_W*m+:`GCR_CT_DL_W] == 16'd1);
    end
  end

  c_ct_release_collision :
  cover property (@(posedge clk) disable iff (rst)
    s_req_valid && !s_req_ready && paced && deadline > 16'd1 && collides);

  c_ct_hold_before_release :
  cover property (@(posedge clk) disable iff (rst) s_req_valid && !s_req_ready && release_next);

  c_ct_overrun : cover property (@(posedge clk) disable iff (rst) overrun_valid);

  // 64 KiB entries
  c_l1_hit_64k :
  cover property (@(posedge clk) disable iff (rst)
    lookup_valid && lookup_hit && lookup_size == `GCR_SIZE_64K);

  c_l1_64k_replaces_4k :
  cover property (@(posedge clk) disable iff (rst)
    fill_target != '0 && fill_replace && fill_size == `GCR_SIZE_64K);

  // the stored page is the walked one; an address fence of a VS entry under hfence.gvma
  // removes it whatever the address and does not count
  wire [`GCR_VPN_W-1:0] fence_vpn = flush_fence[`GCR_FENCE_VPN];
  wire by_gpa = flush_fence[`GCR_FENCE_TYPE] == `GCR_FENCE_GVMA
             || flush_fence[`GCR_FENCE_TYPE] == 2'd3;
  logic fence_other_page;

  always_comb begin
    fence_other_page = 1'b0;
    for (int i = 0; i < L1_ENTRIES; i++) begin
      if (entry_valid[i] && fence_match[i] && entry_size[i] == `GCR_SIZE_64K
          && !(by_gpa && entry_kind[i] == `GCR_KIND_VS)
          && fence_vpn[`GCR_VPN_W-1:4] == entry_vpn[i][`GCR_VPN_W-1:4]
          && fence_vpn[3:0] != entry_vpn[i][3:0]) begin
        fence_other_page = 1'b1;
      end
    end
  end

  c_l1_fence_64k_other_page :
  cover property (@(posedge clk) disable iff (rst)
    flush_fence_valid && flush_fence[`GCR_FENCE_AV] && fence_other_page);

endmodule

bind gcr_l1tlb gcr_l1tlb_cov #(
    .L1_ENTRIES(L1_ENTRIES),
    .NDOMAINS  (NDOMAINS)
) u_l1tlb_cov (
    .clk            (clk),
    .rst            (rst),
    .s_req_valid    (s_req_valid),
    .s_req_ready    (s_req_ready),
    .s_req          (s_req),
    .ct_enable      (ct_enable),
    .ct_deadline    (ct_deadline),
    .ct_pending     (ct_pending),
    .ct_remain      (ct_remain),
    .ct_peer_pending(ct_peer_pending),
    .ct_peer_remain (ct_peer_remain),
    .overrun_valid  (overrun_valid),
    .lookup_valid     (u_cam.lookup_valid),
    .lookup_hit       (u_cam.lookup_hit),
    .lookup_size      (u_cam.lookup_size),
    .fill_target      (u_cam.fill_target),
    .fill_replace     (u_cam.replace_smaller),
    .fill_size        (u_cam.fill_size),
    .flush_fence_valid(flush_fence_valid),
    .flush_fence      (flush_fence),
    .fence_match      (u_cam.fence_match),
    .entry_valid      (u_cam.valid_reg),
    .entry_vpn        (u_cam.vpn_reg),
    .entry_kind       (u_cam.kind_reg),
    .entry_size       (u_cam.size_reg)
);
