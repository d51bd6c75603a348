`include "gcr_defs.vh"

module gcr_fv_axi #(
    parameter NWALKERS = 3
) (
    input wire clk,
    input wire rst,

    input wire [NWALKERS-1:0] s_ar_valid,
    input wire [NWALKERS*`GCR_PA_W-1:0] s_ar_addr,
    input wire [NWALKERS-1:0] s_r_ready,

    input wire m_axi_arready,
    input wire m_axi_rvalid,
    input wire [`GCR_AXI_ID_W-1:0] m_axi_rid,
    input wire [`GCR_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast
);

  localparam IDS = 1 << `GCR_AXI_ID_W;
  localparam PA_W = `GCR_PA_W;
  localparam PTE_W = `GCR_PTE_WIDTH;

  wire [NWALKERS-1:0] s_ar_ready;
  wire [NWALKERS-1:0] s_r_valid;
  wire [NWALKERS*PTE_W-1:0] s_r_data;
  wire [NWALKERS-1:0] s_r_error;
  wire m_axi_arvalid;
  wire [`GCR_AXI_ID_W-1:0] m_axi_arid;
  wire [PA_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [2:0] m_axi_arprot;
  wire m_axi_rready;

  gcr_axi #(
      .NWALKERS(NWALKERS)
  ) u_axi (
      .clk          (clk),
      .rst          (rst),
      .s_ar_valid   (s_ar_valid),
      .s_ar_ready   (s_ar_ready),
      .s_ar_addr    (s_ar_addr),
      .s_r_valid    (s_r_valid),
      .s_r_ready    (s_r_ready),
      .s_r_data     (s_r_data),
      .s_r_error    (s_r_error),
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
      .m_axi_rlast  (m_axi_rlast)
  );

  // reset in the first cycle
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  always @(*) begin
    if (first) begin
      assume (rst);
    end
  end

  // Walker side: a walker has one read outstanding, from its address handshake until it
  // takes the data (walker description of the architecture). It may drop a request before
  // it is granted.
  reg [NWALKERS-1:0] walker_open;
  reg [PA_W-1:0] walker_addr[0:NWALKERS-1];
  reg [PTE_W-1:0] beat_data[0:NWALKERS-1];
  reg [NWALKERS-1:0] beat_error;

  // AXI side: reads accepted by the slave and not yet answered, cleared with the block's
  // reset, and the slave answers only those (AXI4 read channels, reset clause of the
  // interface specification).
  reg [IDS-1:0] slave_open;

  integer w;
  integer i;

  always @(*) begin
    if (!rst) begin
      for (w = 0; w < NWALKERS; w = w + 1) begin
        if (walker_open[w]) begin
          assume (!s_ar_valid[w]);
        end
      end
      if (m_axi_rvalid) begin
        assume (slave_open[m_axi_rid]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      walker_open <= {NWALKERS{1'b0}};
      slave_open  <= {IDS{1'b0}};
    end else begin
      for (w = 0; w < NWALKERS; w = w + 1) begin
        if (s_ar_valid[w] && s_ar_ready[w]) begin
          walker_open[w] <= 1'b1;
          walker_addr[w] <= s_ar_addr[w*PA_W+:PA_W];
        end else if (s_r_valid[w] && s_r_ready[w]) begin
          walker_open[w] <= 1'b0;
        end
      end
      for (i = 0; i < IDS; i = i + 1) begin
        if (m_axi_arvalid && m_axi_arready && m_axi_arid == i) begin
          slave_open[i] <= 1'b1;
        end else if (m_axi_rvalid && m_axi_rready && m_axi_rid == i) begin
          slave_open[i] <= 1'b0;
        end
      end
    end
    for (w = 0; w < NWALKERS; w = w + 1) begin
      if (m_axi_rvalid && m_axi_rid == w) begin
        beat_data[w]  <= m_axi_rdata;
        beat_error[w] <= m_axi_rresp[1];
      end
    end
  end

  // beat of the last cycle, per id
  reg [IDS-1:0] beat_last;

  always @(posedge clk) begin
    for (i = 0; i < IDS; i = i + 1) begin
      beat_last[i] <= !rst && m_axi_rvalid && m_axi_rid == i;
    end
  end

  always @(posedge clk) begin
    if (!first && !rst) begin
      // at most one read in flight per id, issued for its own walker with that walker's address
      if (m_axi_arvalid) begin
        assert (m_axi_arid < NWALKERS);
        assert (!slave_open[m_axi_arid]);
        assert (walker_open[m_axi_arid]);
        assert (m_axi_araddr == walker_addr[m_axi_arid]);
      end
      assert (m_axi_rready);

      for (w = 0; w < NWALKERS; w = w + 1) begin
        // every beat reaches the walker of its id in the next cycle, and only that one
        if (beat_last[w]) begin
          assert (s_r_valid[w]);
        end
        if (s_r_valid[w]) begin
          assert (s_r_data[w*PTE_W+:PTE_W] == beat_data[w]);
          assert (s_r_error[w] == beat_error[w]);
          // no response without a request
          assert (walker_open[w]);
        end
        // a beat never lands on data the walker has not taken
        if (m_axi_rvalid && m_axi_rid == w) begin
          assert (!s_r_valid[w]);
        end
      end
    end
  end

endmodule
