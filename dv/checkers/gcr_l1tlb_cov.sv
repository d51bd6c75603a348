`include "gcr_defs.vh"

module gcr_l1tlb_cov #(
    parameter NDOMAINS = 16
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

    input wire overrun_valid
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

endmodule

bind gcr_l1tlb gcr_l1tlb_cov #(
    .NDOMAINS(NDOMAINS)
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
    .overrun_valid  (overrun_valid)
);
