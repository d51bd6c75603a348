`include "gcr_defs.vh"

module gcr_csr_chk #(
    parameter NDOMAINS = 16
) (
    input wire                clk,
    input wire                rst,
    input wire                s_apb_psel,
    input wire                s_apb_penable,
    input wire                s_apb_pready,
    input wire [        31:0] s_apb_prdata,
    input wire                s_apb_pslverr,
    input wire                irq,
    input wire                irq_en_reg,
    input wire [         4:0] fq_count,
    input wire                dflush_valid,
    input wire                dflush_ready,
    input wire [NDOMAINS-1:0] dflush_domains,
    input wire                rekey_valid,
    input wire                rekey_ready,
    input wire [`GCR_DOM_W-1:0] rekey_domain
);

  localparam DEPTH = 16;

  wire access = s_apb_psel && s_apb_penable;

  // apb: nothing accepted in reset, an error only with ready
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !s_apb_pready && !s_apb_pslverr);

  a_error_with_ready :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_pready);

  // an access phase after a setup phase out of reset has no wait state
  a_no_wait :
  assert property (@(posedge clk) disable iff (rst)
    $past(!rst && s_apb_psel && !s_apb_penable) && access |-> s_apb_pready);

  // at most one wait state otherwise
  a_one_wait :
  assert property (@(posedge clk) disable iff (rst)
    access && !s_apb_pready |=> !(s_apb_psel && s_apb_penable) || s_apb_pready);

  // response held from ready until the transfer completes
  a_response_stable :
  assert property (@(posedge clk) disable iff (rst)
    s_apb_psel && s_apb_pready && !access |=> s_apb_pready && $stable(s_apb_prdata)
      && $stable(s_apb_pslverr));

  a_error_data_zero :
  assert property (@(posedge clk) disable iff (rst)
    access && s_apb_pslverr |-> s_apb_prdata == 32'd0);

  // fault queue
  a_fq_bound :
  assert property (@(posedge clk) disable iff (rst) fq_count <= DEPTH);

  a_fq_step :
  assert property (@(posedge clk) disable iff (rst)
    $past(!rst) |-> fq_count - $past(fq_count) <= 5'd1 || $past(fq_count) - fq_count <= 5'd1);

  a_irq :
  assert property (@(posedge clk) disable iff (rst) irq == (irq_en_reg && fq_count != 5'd0));

  // flush and rekey handshakes
  a_dflush_hold :
  assert property (@(posedge clk) disable iff (rst)
    dflush_valid && !dflush_ready |=> dflush_valid && $stable(dflush_domains));

  a_dflush_nonempty :
  assert property (@(posedge clk) disable iff (rst) dflush_valid |-> dflush_domains != '0);

  a_rekey_hold :
  assert property (@(posedge clk) disable iff (rst)
    rekey_valid && !rekey_ready |=> rekey_valid && $stable(rekey_domain));

  a_rekey_domain :
  assert property (@(posedge clk) disable iff (rst) rekey_valid |-> int'(rekey_domain) < NDOMAINS);

endmodule

bind gcr_csr gcr_csr_chk #(
    .NDOMAINS(NDOMAINS)
) u_gcr_csr_chk (
    .clk           (clk),
    .rst           (rst),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pready  (s_apb_pready),
    .s_apb_prdata  (s_apb_prdata),
    .s_apb_pslverr (s_apb_pslverr),
    .irq           (irq),
    .irq_en_reg    (irq_en_reg),
    .fq_count      (fq_count),
    .dflush_valid  (dflush_valid),
    .dflush_ready  (dflush_ready),
    .dflush_domains(dflush_domains),
    .rekey_valid   (rekey_valid),
    .rekey_ready   (rekey_ready),
    .rekey_domain  (rekey_domain)
);
