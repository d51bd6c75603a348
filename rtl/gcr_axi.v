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
    input  wire [               NWALKERS-1:0] s_ar_lock,
    output wire [               NWALKERS-1:0] s_r_valid,
    input  wire [               NWALKERS-1:0] s_r_ready,
    output wire [NWALKERS*`GCR_PTE_WIDTH-1:0] s_r_data,
    output wire [             NWALKERS*2-1:0] s_r_resp,

    // writes from the walkers, address and data in one handshake
    input  wire [               NWALKERS-1:0] s_aw_valid,
    output wire [               NWALKERS-1:0] s_aw_ready,
    input  wire [     NWALKERS*`GCR_PA_W-1:0] s_aw_addr,
    input  wire [NWALKERS*`GCR_PTE_WIDTH-1:0] s_aw_data,
    output wire [               NWALKERS-1:0] s_b_valid,
    input  wire [               NWALKERS-1:0] s_b_ready,
    output wire [             NWALKERS*2-1:0] s_b_resp,

    // axi4 master, read channels
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `GCR_AXI_ID_W-1:0] m_axi_arid,
    output wire [      `GCR_PA_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                2:0] m_axi_arprot,
    output wire [                3:0] m_axi_arcache,
    output wire                       m_axi_arlock,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `GCR_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`GCR_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    // every read is a single beat, so the last flag carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */

    // axi4 master, write channels
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [  `GCR_AXI_ID_W-1:0] m_axi_awid,
    output wire [      `GCR_PA_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire [                2:0] m_axi_awprot,
    output wire [                3:0] m_axi_awcache,
    output wire                       m_axi_awlock,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [`GCR_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [                7:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    input  wire [  `GCR_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp
);

  localparam ID_W = `GCR_AXI_ID_W;
  localparam PA_W = `GCR_PA_W;
  localparam PTE_W = `GCR_PTE_WIDTH;

  // normal, non-cacheable, bufferable
  localparam [3:0] CACHE = 4'b0011;

  // ar register, held until the slave takes it
  reg                 arvalid_reg;
  reg  [    ID_W-1:0] arid_reg;
  reg  [    PA_W-1:0] araddr_reg;
  reg                 arlock_reg;

  wire                ar_load = !arvalid_reg || m_axi_arready;
  wire [NWALKERS-1:0] ar_grant;

  gcr_walk_rr #(
      .N(NWALKERS)
  ) u_ar_rr (
      .clk   (clk),
      .rst   (rst),
      .req   (s_ar_valid),
      .enable(ar_load),
      .grant (ar_grant)
  );

  reg     [ID_W-1:0] grant_id;
  reg     [PA_W-1:0] grant_addr;
  reg                grant_lock;
  integer            g;

  always @* begin
    grant_id   = {ID_W{1'b0}};
    grant_addr = {PA_W{1'b0}};
    grant_lock = 1'b0;
    for (g = 0; g < NWALKERS; g = g + 1) begin
      grant_id   = grant_id | ({ID_W{ar_grant[g]}} & g[ID_W-1:0]);
      grant_addr = grant_addr | ({PA_W{ar_grant[g]}} & s_ar_addr[g*PA_W+:PA_W]);
      grant_lock = grant_lock | (ar_grant[g] & s_ar_lock[g]);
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
      arlock_reg <= grant_lock;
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
  assign m_axi_arcache = CACHE;
  assign m_axi_arlock  = arlock_reg;

  // one r buffer per walker, never full since each walker has one transaction out
  reg [      NWALKERS-1:0] rbuf_valid_reg;
  reg [NWALKERS*PTE_W-1:0] rbuf_data_reg;
  reg [    NWALKERS*2-1:0] rbuf_resp_reg;

  assign m_axi_rready = !rst;

  genvar w;
  generate
    for (w = 0; w < NWALKERS; w = w + 1) begin : g_rbuf
      localparam [ID_W-1:0] ID = w;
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
          rbuf_data_reg[w*PTE_W+:PTE_W] <= m_axi_rdata;
          rbuf_resp_reg[w*2+:2] <= m_axi_rresp;
        end
      end
    end
  endgenerate

  assign s_r_valid = rbuf_valid_reg;
  assign s_r_data  = rbuf_data_reg;
  assign s_r_resp  = rbuf_resp_reg;

  // aw and w registers, loaded together once both have been taken
  reg                 awvalid_reg;
  reg                 wvalid_reg;
  reg  [    ID_W-1:0] awid_reg;
  reg  [    PA_W-1:0] awaddr_reg;
  reg  [   PTE_W-1:0] wdata_reg;

  wire                aw_free = !awvalid_reg || m_axi_awready;
  wire                w_free = !wvalid_reg || m_axi_wready;
  wire                write_load = aw_free && w_free;
  wire [NWALKERS-1:0] aw_grant;

  gcr_walk_rr #(
      .N(NWALKERS)
  ) u_aw_rr (
      .clk   (clk),
      .rst   (rst),
      .req   (s_aw_valid),
      .enable(write_load),
      .grant (aw_grant)
  );

  reg     [ ID_W-1:0] write_id;
  reg     [ PA_W-1:0] write_addr;
  reg     [PTE_W-1:0] write_data;
  integer             v;

  always @* begin
    write_id   = {ID_W{1'b0}};
    write_addr = {PA_W{1'b0}};
    write_data = {PTE_W{1'b0}};
    for (v = 0; v < NWALKERS; v = v + 1) begin
      write_id   = write_id | ({ID_W{aw_grant[v]}} & v[ID_W-1:0]);
      write_addr = write_addr | ({PA_W{aw_grant[v]}} & s_aw_addr[v*PA_W+:PA_W]);
      write_data = write_data | ({PTE_W{aw_grant[v]}} & s_aw_data[v*PTE_W+:PTE_W]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      awvalid_reg <= 1'b0;
      wvalid_reg  <= 1'b0;
    end else if (write_load) begin
      awvalid_reg <= |aw_grant;
      wvalid_reg  <= |aw_grant;
    end else begin
      awvalid_reg <= awvalid_reg && !m_axi_awready;
      wvalid_reg  <= wvalid_reg && !m_axi_wready;
    end
  end

  always @(posedge clk) begin
    if (write_load && |aw_grant) begin
      awid_reg   <= write_id;
      awaddr_reg <= write_addr;
      wdata_reg  <= write_data;
    end
  end

  assign s_aw_ready    = aw_grant;
  assign m_axi_awvalid = awvalid_reg && !rst;
  assign m_axi_awid    = awid_reg;
  assign m_axi_awaddr  = awaddr_reg;
  assign m_axi_awlen   = 8'd0;
  assign m_axi_awsize  = 3'd3;
  assign m_axi_awburst = 2'd1;
  assign m_axi_awprot  = 3'b001;
  assign m_axi_awcache = CACHE;
  assign m_axi_awlock  = 1'b1;
  assign m_axi_wvalid  = wvalid_reg && !rst;
  assign m_axi_wdata   = wdata_reg;
  assign m_axi_wstrb   = 8'hff;
  assign m_axi_wlast   = 1'b1;

  // one b buffer per walker, so the response channel never waits on a walker
  reg [  NWALKERS-1:0] bbuf_valid_reg;
  reg [NWALKERS*2-1:0] bbuf_resp_reg;

  assign m_axi_bready = !rst;

  generate
    for (w = 0; w < NWALKERS; w = w + 1) begin : g_bbuf
      localparam [ID_W-1:0] ID = w;
      wire beat = m_axi_bvalid && (m_axi_bid == ID);

      always @(posedge clk) begin
        if (rst) begin
          bbuf_valid_reg[w] <= 1'b0;
        end else if (beat) begin
          bbuf_valid_reg[w] <= 1'b1;
        end else if (s_b_ready[w]) begin
          bbuf_valid_reg[w] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (beat) begin
          bbuf_resp_reg[w*2+:2] <= m_axi_bresp;
        end
      end
    end
  endgenerate

  assign s_b_valid = bbuf_valid_reg;
  assign s_b_resp  = bbuf_resp_reg;

endmodule
