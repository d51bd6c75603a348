`include "gcr_defs.vh"

module tb_gate_reset;

  localparam integer NCORES = 2;
  parameter integer RESET_CYCLES = 8;
  localparam integer RUN_CYCLES = 64;
  localparam integer CONTROL_W = 4 * NCORES + 18;
  localparam integer ACCEPTING_W = 2 * NCORES + 4;
  localparam integer OFFERING_W = 2 * NCORES + 3;

  reg clk;
  reg rst;

  wire [NCORES-1:0]              s_xlat_ready;
  wire [NCORES-1:0]              s_xlat_rsp_valid;
  wire [NCORES*`GCR_TAG_W-1:0]   s_xlat_rsp_tag;
  wire [NCORES*`GCR_PA_W-1:0]    s_xlat_rsp_pa;
  wire [NCORES-1:0]              s_xlat_rsp_fault;
  wire [NCORES*`GCR_CAUSE_W-1:0] s_xlat_rsp_cause;
  wire [NCORES*`GCR_RSP_GPA_W-1:0] s_xlat_rsp_gpa;
  wire [NCORES-1:0]              s_xlat_rsp_implicit;
  wire [NCORES-1:0]              s_xlat_rsp_implicit_write;
  wire [NCORES-1:0]              s_fence_ready;
  wire [NCORES-1:0]              s_fence_done_valid;
  wire                           m_axi_arvalid;
  wire [`GCR_AXI_ID_W-1:0]       m_axi_arid;
  wire [`GCR_PA_W-1:0]           m_axi_araddr;
  wire [7:0]                     m_axi_arlen;
  wire [2:0]                     m_axi_arsize;
  wire [1:0]                     m_axi_arburst;
  wire [2:0]                     m_axi_arprot;
  wire [3:0]                     m_axi_arcache;
  wire                           m_axi_arlock;
  wire                           m_axi_rready;
  wire                           m_axi_awvalid;
  wire [`GCR_AXI_ID_W-1:0]       m_axi_awid;
  wire [`GCR_PA_W-1:0]           m_axi_awaddr;
  wire [7:0]                     m_axi_awlen;
  wire [2:0]                     m_axi_awsize;
  wire [1:0]                     m_axi_awburst;
  wire [2:0]                     m_axi_awprot;
  wire [3:0]                     m_axi_awcache;
  wire                           m_axi_awlock;
  wire                           m_axi_wvalid;
  wire [`GCR_AXI_DATA_W-1:0]     m_axi_wdata;
  wire [7:0]                     m_axi_wstrb;
  wire                           m_axi_wlast;
  wire                           m_axi_bready;
  wire                           s_apb_pready;
  wire [31:0]                    s_apb_prdata;
  wire                           s_apb_pslverr;
  wire                           s_entropy_ready;
  wire                           irq;

  // every input known and idle, so any unknown output comes from the netlist
  gcr_top dut (
    .clk(clk),
    .rst(rst),
    .s_xlat_valid({NCORES{1'b0}}),
    .s_xlat_ready(s_xlat_ready),
    .s_xlat_tag({NCORES*`GCR_TAG_W{1'b0}}),
    .s_xlat_va({NCORES*`GCR_VA_W{1'b0}}),
    .s_xlat_access({NCORES*`GCR_ACC_W{1'b0}}),
    .s_xlat_priv({NCORES*`GCR_PRIV_W{1'b0}}),
    .s_xlat_virt({NCORES{1'b0}}),
    .s_xlat_sum({NCORES{1'b0}}),
    .s_xlat_mxr({NCORES{1'b0}}),
    .s_xlat_gmxr({NCORES{1'b0}}),
    .s_xlat_asid({NCORES*`GCR_ASID_W{1'b0}}),
    .s_xlat_vmid({NCORES*`GCR_VMID_W{1'b0}}),
    .s_xlat_domain({NCORES*`GCR_DOM_W{1'b0}}),
    .s_xlat_satp_mode({NCORES*`GCR_MODE_W{1'b0}}),
    .s_xlat_satp_ppn({NCORES*`GCR_PPN_W{1'b0}}),
    .s_xlat_hgatp_mode({NCORES*`GCR_MODE_W{1'b0}}),
    .s_xlat_hgatp_ppn({NCORES*`GCR_PPN_W{1'b0}}),
    .s_xlat_adue({NCORES{1'b0}}),
    .s_xlat_gadue({NCORES{1'b0}}),
    .s_xlat_rsp_valid(s_xlat_rsp_valid),
    .s_xlat_rsp_ready({NCORES{1'b1}}),
    .s_xlat_rsp_tag(s_xlat_rsp_tag),
    .s_xlat_rsp_pa(s_xlat_rsp_pa),
    .s_xlat_rsp_fault(s_xlat_rsp_fault),
    .s_xlat_rsp_cause(s_xlat_rsp_cause),
    .s_xlat_rsp_gpa(s_xlat_rsp_gpa),
    .s_xlat_rsp_implicit(s_xlat_rsp_implicit),
    .s_xlat_rsp_implicit_write(s_xlat_rsp_implicit_write),
    .s_fence_valid({NCORES{1'b0}}),
    .s_fence_ready(s_fence_ready),
    .s_fence_type({NCORES*2{1'b0}}),
    .s_fence_op({NCORES*2{1'b0}}),
    .s_fence_addr({NCORES*`GCR_VA_W{1'b0}}),
    .s_fence_addr_valid({NCORES{1'b0}}),
    .s_fence_asid({NCORES*`GCR_ASID_W{1'b0}}),
    .s_fence_asid_valid({NCORES{1'b0}}),
    .s_fence_vmid({NCORES*`GCR_VMID_W{1'b0}}),
    .s_fence_vmid_valid({NCORES{1'b0}}),
    .s_fence_domain({NCORES*`GCR_DOM_W{1'b0}}),
    .s_fence_domain_only({NCORES{1'b0}}),
    .s_fence_done_valid(s_fence_done_valid),
    .s_fence_done_ready({NCORES{1'b1}}),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(1'b1),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arlock(m_axi_arlock),
    .m_axi_rvalid(1'b0),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid({`GCR_AXI_ID_W{1'b0}}),
    .m_axi_rdata({`GCR_AXI_DATA_W{1'b0}}),
    .m_axi_rresp(2'b00),
    .m_axi_rlast(1'b0),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(1'b1),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awlock(m_axi_awlock),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(1'b1),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bvalid(1'b0),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid({`GCR_AXI_ID_W{1'b0}}),
    .m_axi_bresp(2'b00),
    .s_apb_psel(1'b0),
    .s_apb_penable(1'b0),
    .s_apb_pwrite(1'b0),
    .s_apb_paddr(12'd0),
    .s_apb_pwdata(32'd0),
    .s_apb_pstrb(4'd0),
    .s_apb_pprot(3'd0),
    .s_apb_pready(s_apb_pready),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .s_entropy_valid(1'b0),
    .s_entropy_ready(s_entropy_ready),
    .s_entropy_data(64'd0),
    .irq(irq)
  );

  // m_axi_arlock is left out because it is AR payload, held in a register without reset
  // like m_axi_araddr, and means nothing until m_axi_arvalid is high
  wire [CONTROL_W-1:0] control = {
    s_xlat_ready,
    s_xlat_rsp_valid,
    s_fence_ready,
    s_fence_done_valid,
    m_axi_arvalid,
    m_axi_arcache,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_awcache,
    m_axi_awlock,
    m_axi_wvalid,
    m_axi_bready,
    s_apb_pready,
    s_apb_pslverr,
    s_entropy_ready,
    irq
  };

  // no port accepts while in reset
  wire [ACCEPTING_W-1:0] accepting = {
    s_xlat_ready,
    s_fence_ready,
    m_axi_rready,
    m_axi_bready,
    s_apb_pready,
    s_entropy_ready
  };

  // no port offers while in reset
  wire [OFFERING_W-1:0] offering = {
    s_xlat_rsp_valid,
    s_fence_done_valid,
    m_axi_arvalid,
    m_axi_awvalid,
    m_axi_wvalid
  };

  integer cycle;
  integer errors;

  always #5 clk = !clk;

  initial begin
    clk = 1'b0;
    rst = 1'b1;
    errors = 0;

    // inputs are known from the start; state is unknown until reset acts
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #1;
      if (cycle > 0 && (^control === 1'bx)) begin
        $display("ERROR reset cycle %0d: control outputs %b", cycle, control);
        errors = errors + 1;
      end
      if (cycle > 0 && accepting !== {ACCEPTING_W{1'b0}}) begin
        $display("ERROR reset cycle %0d: a port is ready in reset: %b", cycle, accepting);
        errors = errors + 1;
      end
      if (cycle > 0 && offering !== {OFFERING_W{1'b0}}) begin
        $display("ERROR reset cycle %0d: a port is valid in reset: %b", cycle, offering);
        errors = errors + 1;
      end
    end

    rst = 1'b0;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #1;
      if (^control === 1'bx) begin
        $display("ERROR cycle %0d after reset: control outputs %b", cycle, control);
        errors = errors + 1;
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
