`include "gcr_defs.vh"

module gcr_fv_axi #(
    parameter NWALKERS = 3
) (
    input wire clk,
    input wire rst,

    input wire [NWALKERS-1:0] s_ar_valid,
    input wire [NWALKERS*`GCR_PA_W-1:0] s_ar_addr,
    input wire [NWALKERS-1:0] s_ar_lock,
    input wire [NWALKERS-1:0] s_r_ready,
    input wire [NWALKERS-1:0] s_aw_valid,
    input wire [NWALKERS*`GCR_PA_W-1:0] s_aw_addr,
    input wire [NWALKERS*`GCR_PTE_WIDTH-1:0] s_aw_data,
    input wire [NWALKERS-1:0] s_b_ready,

    input wire m_axi_arready,
    input wire m_axi_rvalid,
    input wire [`GCR_AXI_ID_W-1:0] m_axi_rid,
    input wire [`GCR_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire m_axi_bvalid,
    input wire [`GCR_AXI_ID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp
);

  localparam IDS = 1 << `GCR_AXI_ID_W;
  localparam PA_W = `GCR_PA_W;
  localparam PTE_W = `GCR_PTE_WIDTH;
  localparam SEQ_W = 4;

  wire [NWALKERS-1:0] s_ar_ready;
  wire [NWALKERS-1:0] s_r_valid;
  wire [NWALKERS*PTE_W-1:0] s_r_data;
  wire [NWALKERS*2-1:0] s_r_resp;
  wire [NWALKERS-1:0] s_aw_ready;
  wire [NWALKERS-1:0] s_b_valid;
  wire [NWALKERS*2-1:0] s_b_resp;
  wire m_axi_arvalid;
  wire [`GCR_AXI_ID_W-1:0] m_axi_arid;
  wire [PA_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [2:0] m_axi_arprot;
  wire [3:0] m_axi_arcache;
  wire m_axi_arlock;
  wire m_axi_rready;
  wire m_axi_awvalid;
  wire [`GCR_AXI_ID_W-1:0] m_axi_awid;
  wire [PA_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [2:0] m_axi_awprot;
  wire [3:0] m_axi_awcache;
  wire m_axi_awlock;
  wire m_axi_wvalid;
  wire [`GCR_AXI_DATA_W-1:0] m_axi_wdata;
  wire [7:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_bready;

  gcr_axi #(
      .NWALKERS(NWALKERS)
  ) u_axi (
      .clk          (clk),
      .rst          (rst),
      .s_ar_valid   (s_ar_valid),
      .s_ar_ready   (s_ar_ready),
      .s_ar_addr    (s_ar_addr),
      .s_ar_lock    (s_ar_lock),
      .s_r_valid    (s_r_valid),
      .s_r_ready    (s_r_ready),
      .s_r_data     (s_r_data),
      .s_r_resp     (s_r_resp),
      .s_aw_valid   (s_aw_valid),
      .s_aw_ready   (s_aw_ready),
      .s_aw_addr    (s_aw_addr),
      .s_aw_data    (s_aw_data),
      .s_b_valid    (s_b_valid),
      .s_b_ready    (s_b_ready),
      .s_b_resp     (s_b_resp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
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

  // Walker side: a walker has one transaction outstanding, read or write, from its request
  // handshake until it takes the response, and asks for the next no earlier than the cycle
  // after (walker description of the architecture). It may drop a request before it is
  // granted. A write goes only to the address of the walker's last exclusive read answered
  // EXOKAY, and each exclusive read serves one write.
  reg [NWALKERS-1:0] walker_read;
  reg [NWALKERS-1:0] walker_write;
  reg [NWALKERS-1:0] walker_lock;
  reg [PA_W-1:0] walker_addr[0:NWALKERS-1];
  reg [PTE_W-1:0] walker_data[0:NWALKERS-1];
  reg [NWALKERS-1:0] walker_monitor;
  reg [PA_W-1:0] walker_monitor_addr[0:NWALKERS-1];
  reg [NWALKERS-1:0] walker_wdata_sent;
  reg [PTE_W-1:0] rbeat_data[0:NWALKERS-1];
  reg [1:0] rbeat_resp[0:NWALKERS-1];
  reg [1:0] bbeat_resp[0:NWALKERS-1];
  reg [`GCR_AXI_ID_W-1:0] write_walker;

  // AXI side: transactions accepted by the slave and not yet answered, cleared with the
  // block's reset, and the slave answers only those; a write is answered only once its
  // address and its data have both been taken, the data beats matching the addresses in
  // order (AXI4 channels, reset clause of the interface specification)
  reg [IDS-1:0] slave_read;
  reg [IDS-1:0] slave_write;
  reg [IDS-1:0] slave_lock;
  reg [PA_W-1:0] slave_addr[0:IDS-1];
  reg [IDS-1:0] slave_monitor;
  reg [PA_W-1:0] slave_monitor_addr[0:IDS-1];
  reg [SEQ_W-1:0] slave_seq[0:IDS-1];
  reg [SEQ_W-1:0] aw_count;
  reg [SEQ_W-1:0] w_count;

  integer w;
  integer i;

  // data of write i taken: the w beats counted past its place in the aw order
  reg [IDS-1:0] slave_wdata;
  reg [SEQ_W-1:0] lead;

  always @(*) begin
    for (i = 0; i < IDS; i = i + 1) begin
      lead = w_count - slave_seq[i];
      slave_wdata[i] = slave_write[i] && (lead != {SEQ_W{1'b0}}) && !lead[SEQ_W-1];
    end
  end

  always @(*) begin
    if (!rst) begin
      for (w = 0; w < NWALKERS; w = w + 1) begin
        if (walker_read[w] || walker_write[w]) begin
          assume (!s_ar_valid[w] && !s_aw_valid[w]);
        end
        assume (!(s_ar_valid[w] && s_aw_valid[w]));
        if (s_aw_valid[w]) begin
          assume (walker_monitor[w]);
          assume (s_aw_addr[w*PA_W+:PA_W] == walker_monitor_addr[w]);
        end
      end
      if (m_axi_rvalid) begin
        assume (slave_read[m_axi_rid]);
      end
      if (m_axi_bvalid) begin
        assume (slave_wdata[m_axi_bid]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      walker_read <= {NWALKERS{1'b0}};
      walker_write <= {NWALKERS{1'b0}};
      walker_monitor <= {NWALKERS{1'b0}};
      walker_wdata_sent <= {NWALKERS{1'b0}};
      write_walker <= {`GCR_AXI_ID_W{1'b0}};
      slave_read <= {IDS{1'b0}};
      slave_write <= {IDS{1'b0}};
      slave_monitor <= {IDS{1'b0}};
      aw_count <= {SEQ_W{1'b0}};
      w_count <= {SEQ_W{1'b0}};
    end else begin
      for (w = 0; w < NWALKERS; w = w + 1) begin
        if (s_ar_valid[w] && s_ar_ready[w]) begin
          walker_read[w] <= 1'b1;
          walker_lock[w] <= s_ar_lock[w];
          walker_addr[w] <= s_ar_addr[w*PA_W+:PA_W];
        end else if (s_r_valid[w] && s_r_ready[w]) begin
          walker_read[w] <= 1'b0;
          if (walker_lock[w]) begin
            walker_monitor[w] <= s_r_resp[w*2+:2] == `GCR_RESP_EXOKAY;
            walker_monitor_addr[w] <= walker_addr[w];
          end
        end
        if (s_aw_valid[w] && s_aw_ready[w]) begin
          walker_write[w] <= 1'b1;
          walker_addr[w] <= s_aw_addr[w*PA_W+:PA_W];
          walker_data[w] <= s_aw_data[w*PTE_W+:PTE_W];
          walker_monitor[w] <= 1'b0;
          walker_wdata_sent[w] <= 1'b0;
          write_walker <= w;
        end else if (s_b_valid[w] && s_b_ready[w]) begin
          walker_write[w] <= 1'b0;
        end
        if (m_axi_wvalid && m_axi_wready && write_walker == w) begin
          walker_wdata_sent[w] <= 1'b1;
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_count <= aw_count + 1'b1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_count <= w_count + 1'b1;
      end
      for (i = 0; i < IDS; i = i + 1) begin
        if (m_axi_arvalid && m_axi_arready && m_axi_arid == i) begin
          slave_read[i] <= 1'b1;
          slave_lock[i] <= m_axi_arlock;
          slave_addr[i] <= m_axi_araddr;
        end else if (m_axi_rvalid && m_axi_rready && m_axi_rid == i) begin
          slave_read[i] <= 1'b0;
          if (slave_lock[i]) begin
            slave_monitor[i] <= m_axi_rresp == `GCR_RESP_EXOKAY;
            slave_monitor_addr[i] <= slave_addr[i];
          end
        end
        if (m_axi_awvalid && m_axi_awready && m_axi_awid == i) begin
          slave_write[i] <= 1'b1;
          slave_seq[i] <= aw_count;
          slave_monitor[i] <= 1'b0;
        end else if (m_axi_bvalid && m_axi_bready && m_axi_bid == i) begin
          slave_write[i] <= 1'b0;
        end
      end
    end
    for (w = 0; w < NWALKERS; w = w + 1) begin
      if (m_axi_rvalid && m_axi_rid == w) begin
        rbeat_data[w] <= m_axi_rdata;
        rbeat_resp[w] <= m_axi_rresp;
      end
      if (m_axi_bvalid && m_axi_bid == w) begin
        bbeat_resp[w] <= m_axi_bresp;
      end
    end
  end

  // beats of the last cycle per id, and the channels left waiting
  reg [IDS-1:0] rbeat_last;
  reg [IDS-1:0] bbeat_last;
  reg ar_wait;
  reg aw_wait;
  reg w_wait;
  reg [`GCR_AXI_ID_W-1:0] arid_last;
  reg [PA_W-1:0] araddr_last;
  reg arlock_last;
  reg [`GCR_AXI_ID_W-1:0] awid_last;
  reg [PA_W-1:0] awaddr_last;
  reg [PTE_W-1:0] wdata_last;

  always @(posedge clk) begin
    for (i = 0; i < IDS; i = i + 1) begin
      rbeat_last[i] <= !rst && m_axi_rvalid && m_axi_rid == i;
      bbeat_last[i] <= !rst && m_axi_bvalid && m_axi_bid == i;
    end
    ar_wait <= !rst && m_axi_arvalid && !m_axi_arready;
    aw_wait <= !rst && m_axi_awvalid && !m_axi_awready;
    w_wait <= !rst && m_axi_wvalid && !m_axi_wready;
    arid_last <= m_axi_arid;
    araddr_last <= m_axi_araddr;
    arlock_last <= m_axi_arlock;
    awid_last <= m_axi_awid;
    awaddr_last <= m_axi_awaddr;
    wdata_last <= m_axi_wdata;
  end

  always @(posedge clk) begin
    if (!first && !rst) begin
      // at most one transaction in flight per id, issued for its own walker
      if (m_axi_arvalid) begin
        assert (m_axi_arid < NWALKERS);
        assert (!slave_read[m_axi_arid] && !slave_write[m_axi_arid]);
        assert (walker_read[m_axi_arid]);
        assert (m_axi_araddr == walker_addr[m_axi_arid]);
        assert (m_axi_arlock == walker_lock[m_axi_arid]);
        assert (m_axi_arcache == 4'b0011);
      end
      if (m_axi_awvalid) begin
        assert (m_axi_awid < NWALKERS);
        assert (!slave_read[m_axi_awid] && !slave_write[m_axi_awid]);
        assert (walker_write[m_axi_awid] && m_axi_awid == write_walker);
        assert (m_axi_awaddr == walker_addr[m_axi_awid]);
        assert (m_axi_awlock && m_axi_awcache == 4'b0011 && m_axi_awlen == 8'd0);
        // an exclusive write only to its id's last exclusive read answered EXOKAY
        assert (slave_monitor[m_axi_awid]);
        assert (m_axi_awaddr == slave_monitor_addr[m_axi_awid]);
      end
      // one data beat per write, with its walker's data
      if (m_axi_wvalid) begin
        assert (walker_write[write_walker] && !walker_wdata_sent[write_walker]);
        assert (m_axi_wdata == walker_data[write_walker]);
        assert (m_axi_wstrb == 8'hff && m_axi_wlast);
      end

      // requests held stable until taken
      if (ar_wait) begin
        assert (m_axi_arvalid && m_axi_arid == arid_last && m_axi_araddr == araddr_last);
        assert (m_axi_arlock == arlock_last);
      end
      if (aw_wait) begin
        assert (m_axi_awvalid && m_axi_awid == awid_last && m_axi_awaddr == awaddr_last);
      end
      if (w_wait) begin
        assert (m_axi_wvalid && m_axi_wdata == wdata_last);
      end

      // responses never stall
      assert (m_axi_rready);
      assert (m_axi_bready);

      for (w = 0; w < NWALKERS; w = w + 1) begin
        // every beat reaches the walker of its id in the next cycle, and only that one
        if (rbeat_last[w]) begin
          assert (s_r_valid[w]);
        end
        if (s_r_valid[w]) begin
          assert (s_r_data[w*PTE_W+:PTE_W] == rbeat_data[w]);
          assert (s_r_resp[w*2+:2] == rbeat_resp[w]);
          // no response without a request
          assert (walker_read[w]);
        end
        if (bbeat_last[w]) begin
          assert (s_b_valid[w]);
        end
        if (s_b_valid[w]) begin
          assert (s_b_resp[w*2+:2] == bbeat_resp[w]);
          assert (walker_write[w]);
        end
        // a beat never lands on a response the walker has not taken
        if (m_axi_rvalid && m_axi_rid == w) begin
          assert (!s_r_valid[w]);
        end
        if (m_axi_bvalid && m_axi_bid == w) begin
          assert (!s_b_valid[w]);
        end
      end
    end
  end

endmodule
