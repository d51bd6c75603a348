`include "gcr_defs.vh"

module gcr_axi_chk #(
  parameter int NWALKERS = 6
) (
  input wire                         clk,
  input wire                         rst,
  input wire                         m_axi_arvalid,
  input wire                         m_axi_arready,
  input wire [`GCR_AXI_ID_W-1:0]     m_axi_arid,
  input wire [`GCR_PA_W-1:0]         m_axi_araddr,
  input wire [7:0]                   m_axi_arlen,
  input wire [2:0]                   m_axi_arsize,
  input wire [1:0]                   m_axi_arburst,
  input wire [2:0]                   m_axi_arprot,
  input wire                         m_axi_rvalid,
  input wire                         m_axi_rready,
  input wire [`GCR_AXI_ID_W-1:0]     m_axi_rid,
  input wire [`GCR_AXI_DATA_W-1:0]   m_axi_rdata,
  input wire [1:0]                   m_axi_rresp,
  input wire [NWALKERS-1:0]          s_ar_valid,
  input wire [NWALKERS-1:0]          s_ar_ready,
  input wire [NWALKERS*`GCR_PA_W-1:0] s_ar_addr,
  input wire [NWALKERS-1:0]          s_r_valid,
  input wire [NWALKERS-1:0]          s_r_ready,
  input wire [NWALKERS*`GCR_PTE_WIDTH-1:0] s_r_data,
  input wire [NWALKERS-1:0]          s_r_error
);

  localparam int IDS = 1 << `GCR_AXI_ID_W;

  // reads outstanding per id, from the ar handshake to the r handshake
  logic [IDS-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == i) outstanding[i] <= 1'b1;
        else if (m_axi_rvalid && m_axi_rready && int'(m_axi_rid) == i) outstanding[i] <= 1'b0;
      end
    end
  end

  // nothing is accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !m_axi_rready);

  a_reset_no_request :
  assert property (@(posedge clk) rst |=> !m_axi_arvalid);

  // ar held with a stable payload until accepted
  a_ar_held :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arprot}));

  a_ar_fields :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_arvalid |-> m_axi_arlen == 8'd0 && m_axi_arsize == 3'd3 && m_axi_arburst == 2'd1 &&
                      m_axi_arprot == 3'b001 && m_axi_araddr[2:0] == 3'b000 && int'(m_axi_arid) < NWALKERS);

  // one read outstanding per id, and every response answers one
  a_one_per_id :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> !outstanding[m_axi_arid]);

  a_rid_outstanding :
  assert property (@(posedge clk) disable iff (rst) m_axi_rvalid |-> outstanding[m_axi_rid]);

  // written without disable iff, which would see the reset edge late
  a_rready_high :
  assert property (@(posedge clk) !rst |-> m_axi_rready);

  // the r buffer of an id is empty when its beat lands
  // the id is range-checked before it indexes the buffers
  /* verilator lint_off WIDTHTRUNC */
  a_rbuf_free :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_rvalid && int'(m_axi_rid) < NWALKERS |-> !s_r_valid[m_axi_rid]);
  /* verilator lint_on WIDTHTRUNC */

  // Walker side: a read is open from its address handshake until the walker takes its data.
  // Every ar carries the address of the walker named by its id, every beat reaches the
  // walker of its id in the next cycle, and no walker sees data without an open read.
  logic [NWALKERS-1:0] walker_open;
  logic [`GCR_PA_W-1:0] walker_addr [NWALKERS];
  logic [NWALKERS-1:0] beat_last;
  logic [`GCR_PTE_WIDTH-1:0] beat_data [NWALKERS];
  logic [NWALKERS-1:0] beat_error;

  always_ff @(posedge clk) begin
    if (rst) begin
      walker_open <= '0;
      beat_last <= '0;
    end else begin
      for (int w = 0; w < NWALKERS; w++) begin
        if (s_ar_valid[w] && s_ar_ready[w]) walker_open[w] <= 1'b1;
        else if (s_r_valid[w] && s_r_ready[w]) walker_open[w] <= 1'b0;
        beat_last[w] <= m_axi_rvalid && int'(m_axi_rid) == w;
      end
    end
    for (int w = 0; w < NWALKERS; w++) begin
      if (s_ar_valid[w] && s_ar_ready[w]) walker_addr[w] <= s_ar_addr[w*`GCR_PA_W+:`GCR_PA_W];
      if (m_axi_rvalid && int'(m_axi_rid) == w) begin
        beat_data[w] <= m_axi_rdata;
        beat_error[w] <= m_axi_rresp == 2'b10 || m_axi_rresp == 2'b11;
      end
    end
  end

  /* verilator lint_off WIDTHTRUNC */
  a_ar_walker :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_arvalid && int'(m_axi_arid) < NWALKERS |->
      walker_open[m_axi_arid] && m_axi_araddr == walker_addr[m_axi_arid]);
  /* verilator lint_on WIDTHTRUNC */

  for (genvar w = 0; w < NWALKERS; w++) begin : g_walker
    a_beat_routed :
    assert property (@(posedge clk) disable iff (rst) beat_last[w] |-> s_r_valid[w]);

    a_data_routed :
    assert property (@(posedge clk) disable iff (rst)
      s_r_valid[w] |-> s_r_data[w*`GCR_PTE_WIDTH+:`GCR_PTE_WIDTH] == beat_data[w] &&
                       s_r_error[w] == beat_error[w]);

    a_no_unasked_data :
    assert property (@(posedge clk) disable iff (rst) s_r_valid[w] |-> walker_open[w]);
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst)
    $onehot0(s_ar_ready) && (s_ar_ready & ~s_ar_valid) == '0);

endmodule

bind gcr_axi gcr_axi_chk #(
  .NWALKERS(NWALKERS)
) u_axi_chk (
  .clk          (clk),
  .rst          (rst),
  .m_axi_arvalid(m_axi_arvalid),
  .m_axi_arready(m_axi_arready),
  .m_axi_arid   (m_axi_arid),
  .m_axi_araddr (m_axi_araddr),
  .m_axi_arlen  (m_axi_arlen),
  .m_axi_arsize (m_axi_arsize),
  .m_axi_arburst(m_axi_arburst),
  .m_axi_arprot (m_axi_arprot),
  .m_axi_rvalid (m_axi_rvalid),
  .m_axi_rready (m_axi_rready),
  .m_axi_rid    (m_axi_rid),
  .m_axi_rdata  (m_axi_rdata),
  .m_axi_rresp  (m_axi_rresp),
  .s_ar_valid   (s_ar_valid),
  .s_ar_ready   (s_ar_ready),
  .s_ar_addr    (s_ar_addr),
  .s_r_valid    (s_r_valid),
  .s_r_ready    (s_r_ready),
  .s_r_data     (s_r_data),
  .s_r_error    (s_r_error)
);
