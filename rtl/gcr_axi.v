`include "gcr_defs.vh"

module gcr_axi #(
    parameter NWALKERS = 6
) (
    input wire clk,
    input wire rst,

    // reads from the walkers
    input  wire [               NWALKERS-1:0] s_ar_valid,
    output wire [               NWALKERS-1:0] s_ar_ready,
    input  wire [     NWALKERS*`GCR_PA_W-1:0] s_ar_addr,
    output wire [               NWALKERS-1:0] s_r_valid,
    input  wire [               NWALKERS-1:0] s_r_ready,
    output wire [NWALKERS*`GCR_PTE_WIDTH-1:0] s_r_data,
    output wire [               NWALKERS-1:0] s_r_error,

    // axi4 read master
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `GCR_AXI_ID_W-1:0] m_axi_arid,
    output wire [      `GCR_PA_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                2:0] m_axi_arprot,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `GCR_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`GCR_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    // every read is a single beat, so the last flag carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       m_axi_rlast
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ar register, held until the slave takes it
  reg                      arvalid_reg;
  reg  [`GCR_AXI_ID_W-1:0] arid_reg;
  reg  [    `GCR_PA_W-1:0] araddr_reg;

  wire                     ar_load = !arvalid_reg || m_axi_arready;
  wire [     NWALKERS-1:0] ar_grant;

  gcr_walk_rr #(
      .N(NWALKERS)
  ) u_ar_rr (
      .clk   (clk),
      .rst   (rst),
      .req   (s_ar_valid),
      .enable(ar_load),
      .grant (ar_grant)
  );

  reg     [`GCR_AXI_ID_W-1:0] grant_id;
  reg     [    `GCR_PA_W-1:0] grant_addr;
  integer                     g;

  always @* begin
    grant_id   = {`GCR_AXI_ID_W{1'b0}};
    grant_addr = {`GCR_PA_W{1'b0}};
    for (g = 0; g < NWALKERS; g = g + 1) begin
      grant_id   = grant_id | ({`GCR_AXI_ID_W{ar_grant[g]}} & g[`GCR_AXI_ID_W-1:0]);
      grant_addr = grant_addr | ({`GCR_PA_W{ar_grant[g]}} & s_ar_addr[g*`GCR_PA_W+:`GCR_PA_W]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      arvalid_reg <= 1'b0;
    end else if (ar_load) begin
      arvalid_reg <= |ar_grant;
    end
  end

  always @(posedge clk) begin
    if (ar_load && |ar_grant) begin
      arid_reg   <= grant_id;
      araddr_reg <= grant_addr;
    end
  end

  assign s_ar_ready    = ar_grant;
  assign m_axi_arvalid = arvalid_reg && !rst;
  assign m_axi_arid    = arid_reg;
  assign m_axi_araddr  = araddr_reg;
  assign m_axi_arlen   = 8'd0;
  assign m_axi_arsize  = 3'd3;
  assign m_axi_arburst = 2'd1;
  assign m_axi_arprot  = 3'b001;

  // one r buffer per walker, never full since each walker has one read out
  reg [               NWALKERS-1:0] rbuf_valid_reg;
  reg [NWALKERS*`GCR_PTE_WIDTH-1:0] rbuf_data_reg;
  reg [               NWALKERS-1:0] rbuf_error_reg;

  assign m_axi_rready = !rst;

  genvar w;
  generate
    for (w = 0; w < NWALKERS; w = w + 1) begin : g_rbuf
      localparam [`GCR_AXI_ID_W-1:0] ID = w;
      wire beat = m_axi_rvalid && (m_axi_rid == ID);

      always @(posedge clk) begin
        if (rst) begin
          rbuf_valid_reg[w] <= 1'b0;
        end else if (beat) begin
          rbuf_valid_reg[w] <= 1'b1;
        end else if (s_r_ready[w]) begin
          rbuf_valid_reg[w] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (beat) begin
          rbuf_data_reg[w*`GCR_PTE_WIDTH+:`GCR_PTE_WIDTH] <= m_axi_rdata;
          rbuf_error_reg[w] <= (m_axi_rresp == 2'b10) || (m_axi_rresp == 2'b11);
        end
      end
    end
  endgenerate

  assign s_r_valid = rbuf_valid_reg;
  assign s_r_data  = rbuf_data_reg;
  assign s_r_error = rbuf_error_reg;

endmodule
