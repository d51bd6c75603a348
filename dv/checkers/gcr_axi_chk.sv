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
  input wire [3:0]                   m_axi_arcache,
  input wire                         m_axi_arlock,
  input wire                         m_axi_rvalid,
  input wire                         m_axi_rready,
  input wire [`GCR_AXI_ID_W-1:0]     m_axi_rid,
  input wire [`GCR_AXI_DATA_W-1:0]   m_axi_rdata,
  input wire [1:0]                   m_axi_rresp,
  input wire                         m_axi_awvalid,
  input wire                         m_axi_awready,
  input wire [`GCR_AXI_ID_W-1:0]     m_axi_awid,
  input wire [`GCR_PA_W-1:0]         m_axi_awaddr,
  input wire [7:0]                   m_axi_awlen,
  input wire [2:0]                   m_axi_awsize,
  input wire [1:0]                   m_axi_awburst,
  input wire [2:0]                   m_axi_awprot,
  input wire [3:0]                   m_axi_awcache,
  input wire                         m_axi_awlock,
  input wire                         m_axi_wvalid,
  input wire                         m_axi_wready,
  input wire [`GCR_AXI_DATA_W-1:0]   m_axi_wdata,
  input wire [7:0]                   m_axi_wstrb,
  input wire                         m_axi_wlast,
  input wire                         m_axi_bvalid,
  input wire                         m_axi_bready,
  input wire [`GCR_AXI_ID_W-1:0]     m_axi_bid,
  input wire [1:0]                   m_axi_bresp,
  input wire [NWALKERS-1:0]          s_ar_valid,
  input wire [NWALKERS-1:0]          s_ar_ready,
  input wire [NWALKERS*`GCR_PA_W-1:0] s_ar_addr,
  input wire [NWALKERS-1:0]          s_ar_lock,
  input wire [NWALKERS-1:0]          s_r_valid,
  input wire [NWALKERS-1:0]          s_r_ready,
  input wire [NWALKERS*`GCR_PTE_WIDTH-1:0] s_r_data,
  input wire [NWALKERS*2-1:0]        s_r_resp,
  input wire [NWALKERS-1:0]          s_aw_valid,
  input wire [NWALKERS-1:0]          s_aw_ready,
  input wire [NWALKERS*`GCR_PA_W-1:0] s_aw_addr,
  input wire [NWALKERS*`GCR_PTE_WIDTH-1:0] s_aw_data,
  input wire [NWALKERS-1:0]          s_b_valid,
  input wire [NWALKERS-1:0]          s_b_ready,
  input wire [NWALKERS*2-1:0]        s_b_resp
);

  localparam int IDS = 1 << `GCR_AXI_ID_W;
  localparam int PA_W = `GCR_PA_W;
  localparam int PTE_W = `GCR_PTE_WIDTH;

  // transactions per id on the bus: reads from ar to r, writes from aw to b, the w half
  // of the write in the register, and the last exclusive read with its answer
  logic [IDS-1:0] read_open;
  logic [IDS-1:0] write_open;
  logic [IDS-1:0] wdata_taken;
  logic [IDS-1:0] read_lock;
  logic [PA_W-1:0] read_addr [IDS];
  logic [IDS-1:0] monitor_set;
  logic [PA_W-1:0] monitor_addr [IDS];

  // the walker whose write sits in the aw and w registers
  int write_walker;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_open <= '0;
      write_open <= '0;
      wdata_taken <= '0;
      monitor_set <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == i) begin
          read_open[i] <= 1'b1;
          read_lock[i] <= m_axi_arlock;
          read_addr[i] <= m_axi_araddr;
        end else if (m_axi_rvalid && m_axi_rready && int'(m_axi_rid) == i) begin
          read_open[i] <= 1'b0;
          if (read_lock[i]) begin
            monitor_set[i] <= m_axi_rresp == `GCR_RESP_EXOKAY;
            monitor_addr[i] <= read_addr[i];
          end
        end
        if (m_axi_awvalid && m_axi_awready && int'(m_axi_awid) == i) begin
          write_open[i] <= 1'b1;
          monitor_set[i] <= 1'b0;
        end else if (m_axi_bvalid && m_axi_bready && int'(m_axi_bid) == i) begin
          write_open[i] <= 1'b0;
        end
        if (m_axi_wvalid && m_axi_wready && write_walker == i) wdata_taken[i] <= 1'b1;
        else if (m_axi_bvalid && m_axi_bready && int'(m_axi_bid) == i) wdata_taken[i] <= 1'b0;
      end
    end
  end

  // nothing is accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !m_axi_rready && !m_axi_bready);

  a_reset_no_request :
  assert property (@(posedge clk) rst |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);

  // ar, aw and w held with a stable payload until accepted
  a_ar_held :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arprot,
               m_axi_arcache, m_axi_arlock}));

  a_aw_held :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awprot,
               m_axi_awcache, m_axi_awlock}));

  a_w_held :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}));

  a_ar_fields :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_arvalid |-> m_axi_arlen == 8'd0 && m_axi_arsize == 3'd3 && m_axi_arburst == 2'd1 &&
                      m_axi_arprot == 3'b001 && m_axi_arcache == 4'b0011 &&
                      m_axi_araddr[2:0] == 3'b000 && int'(m_axi_arid) < NWALKERS);

  a_aw_fields :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_awvalid |-> m_axi_awlen == 8'd0 && m_axi_awsize == 3'd3 && m_axi_awburst == 2'd1 &&
                      m_axi_awprot == 3'b001 && m_axi_awcache == 4'b0011 && m_axi_awlock &&
                      m_axi_awaddr[2:0] == 3'b000 && int'(m_axi_awid) < NWALKERS);

  a_w_fields :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_wvalid |-> m_axi_wstrb == 8'hff && m_axi_wlast);

  // one transaction per id, read or write, and every response answers one
  a_one_per_id_read :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_arvalid |-> !read_open[m_axi_arid] && !write_open[m_axi_arid]);

  a_one_per_id_write :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_awvalid |-> !read_open[m_axi_awid] && !write_open[m_axi_awid]);

  a_rid_outstanding :
  assert property (@(posedge clk) disable iff (rst) m_axi_rvalid |-> read_open[m_axi_rid]);

  a_bid_outstanding :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_bvalid |-> write_open[m_axi_bid] && wdata_taken[m_axi_bid]);

  // an exclusive write goes to the address of its id's last exclusive read, answered EXOKAY
  a_exclusive_pair :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_awvalid |-> monitor_set[m_axi_awid] && m_axi_awaddr == monitor_addr[m_axi_awid]);

  // written without disable iff, which would see the reset edge late
  a_rready_high :
  assert property (@(posedge clk) !rst |-> m_axi_rready);

  a_bready_high :
  assert property (@(posedge clk) !rst |-> m_axi_bready);

  // the r and b buffers of an id are empty when its beat lands
  // the id is range-checked before it indexes the buffers
  /* verilator lint_off WIDTHTRUNC */
  a_rbuf_free :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_rvalid && int'(m_axi_rid) < NWALKERS |-> !s_r_valid[m_axi_rid]);

  a_bbuf_free :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_bvalid && int'(m_axi_bid) < NWALKERS |-> !s_b_valid[m_axi_bid]);
  /* verilator lint_on WIDTHTRUNC */

  // Walker side: a transaction is open from its request handshake until the walker takes
  // its response. Every ar and aw carries the address of the walker named by its id, every
  // beat reaches the walker of its id in the next cycle, and no walker sees a response
  // without an open transaction.
  logic [NWALKERS-1:0] walker_read;
  logic [NWALKERS-1:0] walker_write;
  logic [PA_W-1:0] walker_addr [NWALKERS];
  logic [NWALKERS-1:0] walker_lock;
  logic [PTE_W-1:0] walker_data [NWALKERS];
  logic [NWALKERS-1:0] rbeat_last;
  logic [PTE_W-1:0] rbeat_data [NWALKERS];
  logic [1:0] rbeat_resp [NWALKERS];
  logic [NWALKERS-1:0] bbeat_last;
  logic [1:0] bbeat_resp [NWALKERS];

  always_ff @(posedge clk) begin
    if (rst) begin
      walker_read <= '0;
      walker_write <= '0;
      rbeat_last <= '0;
      bbeat_last <= '0;
      write_walker <= 0;
    end else begin
      for (int w = 0; w < NWALKERS; w++) begin
        if (s_ar_valid[w] && s_ar_ready[w]) walker_read[w] <= 1'b1;
        else if (s_r_valid[w] && s_r_ready[w]) walker_read[w] <= 1'b0;
        if (s_aw_valid[w] && s_aw_ready[w]) begin
          walker_write[w] <= 1'b1;
          write_walker <= w;
        end else if (s_b_valid[w] && s_b_ready[w]) begin
          walker_write[w] <= 1'b0;
        end
        rbeat_last[w] <= m_axi_rvalid && int'(m_axi_rid) == w;
        bbeat_last[w] <= m_axi_bvalid && int'(m_axi_bid) == w;
      end
    end
    for (int w = 0; w < NWALKERS; w++) begin
      if (s_ar_valid[w] && s_ar_ready[w]) begin
        walker_addr[w] <= s_ar_addr[w*PA_W+:PA_W];
        walker_lock[w] <= s_ar_lock[w];
      end
      if (s_aw_valid[w] && s_aw_ready[w]) begin
        walker_addr[w] <= s_aw_addr[w*PA_W+:PA_W];
        walker_data[w] <= s_aw_data[w*PTE_W+:PTE_W];
      end
      if (m_axi_rvalid && int'(m_axi_rid) == w) begin
        rbeat_data[w] <= m_axi_rdata;
        rbeat_resp[w] <= m_axi_rresp;
      end
      if (m_axi_bvalid && int'(m_axi_bid) == w) bbeat_resp[w] <= m_axi_bresp;
    end
  end

  /* verilator lint_off WIDTHTRUNC */
  a_ar_walker :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_arvalid && int'(m_axi_arid) < NWALKERS |->
      walker_read[m_axi_arid] && m_axi_araddr == walker_addr[m_axi_arid] &&
      m_axi_arlock == walker_lock[m_axi_arid]);

  a_aw_walker :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_awvalid && int'(m_axi_awid) < NWALKERS |->
      walker_write[m_axi_awid] && m_axi_awaddr == walker_addr[m_axi_awid] &&
      int'(m_axi_awid) == write_walker);
  /* verilator lint_on WIDTHTRUNC */

  a_w_walker :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_wvalid |-> walker_write[write_walker] && m_axi_wdata == walker_data[write_walker]);

  for (genvar w = 0; w < NWALKERS; w++) begin : g_walker
    // one transaction per walker, the next asked for no earlier than the cycle that
    // takes the last response
    a_walker_one :
    assert property (@(posedge clk) disable iff (rst)
      (s_ar_valid[w] && s_ar_ready[w]) || (s_aw_valid[w] && s_aw_ready[w]) |->
        !(s_ar_valid[w] && s_ar_ready[w] && s_aw_valid[w] && s_aw_ready[w]) &&
        (!walker_read[w] || (s_r_valid[w] && s_r_ready[w])) &&
        (!walker_write[w] || (s_b_valid[w] && s_b_ready[w])));

    a_rbeat_routed :
    assert property (@(posedge clk) disable iff (rst) rbeat_last[w] |-> s_r_valid[w]);

    a_rdata_routed :
    assert property (@(posedge clk) disable iff (rst)
      s_r_valid[w] |-> s_r_data[w*PTE_W+:PTE_W] == rbeat_data[w] &&
                       s_r_resp[w*2+:2] == rbeat_resp[w]);

    a_no_unasked_data :
    assert property (@(posedge clk) disable iff (rst) s_r_valid[w] |-> walker_read[w]);

    a_bbeat_routed :
    assert property (@(posedge clk) disable iff (rst) bbeat_last[w] |-> s_b_valid[w]);

    a_bresp_routed :
    assert property (@(posedge clk) disable iff (rst)
      s_b_valid[w] |-> s_b_resp[w*2+:2] == bbeat_resp[w]);

    a_no_unasked_b :
    assert property (@(posedge clk) disable iff (rst) s_b_valid[w] |-> walker_write[w]);
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst)
    $onehot0(s_ar_ready) && (s_ar_ready & ~s_ar_valid) == '0);

  a_write_grant_onehot :
  assert property (@(posedge clk) disable iff (rst)
    $onehot0(s_aw_ready) && (s_aw_ready & ~s_aw_valid) == '0);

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
  .m_axi_arcache(m_axi_arcache),
  .m_axi_arlock (m_axi_arlock),
  .m_axi_rvalid (m_axi_rvalid),
  .m_axi_rready (m_axi_rready),
  .m_axi_rid    (m_axi_rid),
  .m_axi_rdata  (m_axi_rdata),
  .m_axi_rresp  (m_axi_rresp),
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
  .m_axi_bresp  (m_axi_bresp),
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
  .s_b_resp     (s_b_resp)
);
