`include "gcr_defs.vh"

module gcr_walk_addr #(
    parameter COUNT_W = 6
) (
    // modes of an incoming request
    input  wire [ `GCR_MODE_W-1:0] req_s1_mode,
    input  wire [ `GCR_MODE_W-1:0] req_g_mode,
    output wire [`GCR_LEVEL_W-1:0] req_s1_top,
    output wire [`GCR_LEVEL_W-1:0] req_g_top,
    output wire                    req_g_bare,

    // the walk in progress
    input  wire [ `GCR_KIND_W-1:0] kind,
    input  wire [`GCR_LEVEL_W-1:0] s1_top,
    input  wire [`GCR_LEVEL_W-1:0] g_top,
    input  wire                    g_bare,
    // a first-stage page number above bit 44 indexes no table
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `GCR_VPN_W-1:0] vpn,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `GCR_VPN_W-1:0] gpa_page,
    input  wire [`GCR_LEVEL_W-1:0] s1_level,
    input  wire [  `GCR_PPN_W-1:0] s1_base,
    input  wire [`GCR_LEVEL_W-1:0] g_level,
    input  wire [  `GCR_PPN_W-1:0] g_base,
    input  wire [  `GCR_PPN_W-1:0] pte_ppn,
    input  wire                    pte_napot,
    input  wire [ `GCR_SIZE_W-1:0] s1_size,
    output wire                    two_stage,
    output reg  [     COUNT_W-1:0] full_count,
    output wire [   `GCR_PA_W-1:0] s1_pte_addr,
    output wire [   `GCR_PA_W-1:0] g_pte_addr,
    output wire                    gpa_in_range,
    output wire [  `GCR_PPN_W-1:0] s1_leaf_page,
    output wire [  `GCR_PPN_W-1:0] g_leaf_page,
    output wire [ `GCR_SIZE_W-1:0] s1_leaf_size,
    output wire [ `GCR_SIZE_W-1:0] g_size,
    output wire [ `GCR_SIZE_W-1:0] g_s1size
);

  localparam INDEX_W = 9;
  localparam ROOT_INDEX_W = INDEX_W + 2;
  localparam [`GCR_LEVEL_W-1:0] LEVEL_0 = 3'd0;
  localparam [`GCR_LEVEL_W-1:0] LEVEL_1 = 3'd1;
  localparam [`GCR_LEVEL_W-1:0] LEVEL_2 = 3'd2;
  localparam [`GCR_LEVEL_W-1:0] LEVEL_3 = 3'd3;
  localparam [`GCR_LEVEL_W-1:0] LEVEL_4 = 3'd4;

  // top level of a mode; a bare g stage has none
  function automatic [`GCR_LEVEL_W-1:0] mode_top;
    input [`GCR_MODE_W-1:0] mode;
    begin
      case (mode)
        `GCR_MODE_SV48: mode_top = LEVEL_3;
        `GCR_MODE_SV57: mode_top = LEVEL_4;
        default: mode_top = LEVEL_2;
      endcase
    end
  endfunction

  // leaf page number: ppn with the low bits of a superpage or napot page taken from the page
  function automatic [`GCR_PPN_W-1:0] leaf_page;
    input [`GCR_PPN_W-1:0] ppn;
    input [4*INDEX_W-1:0] page;
    input [`GCR_LEVEL_W-1:0] level;
    input napot;
    begin
      case (level)
        LEVEL_0:
        leaf_page = napot ? {ppn[`GCR_PPN_W-1:`GCR_NAPOT_BITS], page[`GCR_NAPOT_BITS-1:0]} : ppn;
        LEVEL_1: leaf_page = {ppn[`GCR_PPN_W-1:INDEX_W], page[INDEX_W-1:0]};
        LEVEL_2: leaf_page = {ppn[`GCR_PPN_W-1:2*INDEX_W], page[2*INDEX_W-1:0]};
        LEVEL_3: leaf_page = {ppn[`GCR_PPN_W-1:3*INDEX_W], page[3*INDEX_W-1:0]};
        default: leaf_page = {ppn[`GCR_PPN_W-1:4*INDEX_W], page[4*INDEX_W-1:0]};
      endcase
    end
  endfunction

  // page size of a leaf
  function automatic [`GCR_SIZE_W-1:0] leaf_size;
    input [`GCR_LEVEL_W-1:0] level;
    input napot;
    begin
      if (napot) leaf_size = `GCR_SIZE_64K;
      else if (level == LEVEL_0) leaf_size = `GCR_SIZE_4K;
      else leaf_size = level + 3'd1;
    end
  endfunction

  // nine-bit table index of a level
  function automatic [INDEX_W-1:0] level_index;
    input [5*INDEX_W-1:0] page;
    input [`GCR_LEVEL_W-1:0] level;
    begin
      case (level)
        LEVEL_0: level_index = page[0*INDEX_W+:INDEX_W];
        LEVEL_1: level_index = page[1*INDEX_W+:INDEX_W];
        LEVEL_2: level_index = page[2*INDEX_W+:INDEX_W];
        LEVEL_3: level_index = page[3*INDEX_W+:INDEX_W];
        default: level_index = page[4*INDEX_W+:INDEX_W];
      endcase
    end
  endfunction

  // mode decode
  assign req_s1_top = mode_top(req_s1_mode);
  assign req_g_top  = mode_top(req_g_mode);
  assign req_g_bare = (req_g_mode == `GCR_MODE_BARE);

  wire kind_vs = (kind == `GCR_KIND_VS);
  wire kind_g = (kind == `GCR_KIND_G);
  // a bare g stage passes every gpa through unchanged
  assign two_stage = kind_vs && !g_bare;

  // full read count of a constant-time walk
  always @* begin
    if (two_stage) begin
      case ({
        s1_top, g_top
      })
        {LEVEL_2, LEVEL_2} : full_count = 6'd15;
        {LEVEL_2, LEVEL_3} : full_count = 6'd19;
        {LEVEL_2, LEVEL_4} : full_count = 6'd23;
        {LEVEL_3, LEVEL_2} : full_count = 6'd19;
        {LEVEL_3, LEVEL_3} : full_count = 6'd24;
        {LEVEL_3, LEVEL_4} : full_count = 6'd29;
        {LEVEL_4, LEVEL_2} : full_count = 6'd23;
        {LEVEL_4, LEVEL_3} : full_count = 6'd29;
        default: full_count = 6'd35;
      endcase
    end else if (kind_g) begin
      full_count = {{(COUNT_W - `GCR_LEVEL_W) {1'b0}}, g_top} + 1'b1;
    end else begin
      full_count = {{(COUNT_W - `GCR_LEVEL_W) {1'b0}}, s1_top} + 1'b1;
    end
  end

  // page numbers
  assign s1_leaf_page = leaf_page(pte_ppn, vpn[4*INDEX_W-1:0], s1_level, pte_napot);
  assign g_leaf_page  = leaf_page(pte_ppn, gpa_page[4*INDEX_W-1:0], g_level, pte_napot);

  // pte addresses
  assign s1_pte_addr  = {s1_base, level_index(vpn[5*INDEX_W-1:0], s1_level), 3'b000};

  // the x4 root is four pages, indexed by two more gpa bits
  reg [ROOT_INDEX_W-1:0] g_root_index;

  always @* begin
    case (g_top)
      LEVEL_2: g_root_index = gpa_page[2*INDEX_W+:ROOT_INDEX_W];
      LEVEL_3: g_root_index = gpa_page[3*INDEX_W+:ROOT_INDEX_W];
      default: g_root_index = gpa_page[4*INDEX_W+:ROOT_INDEX_W];
    endcase
  end

  wire [`GCR_PA_W-1:0] g_root_addr = {g_base[`GCR_PPN_W-1:2], g_root_index, 3'b000};
  wire [`GCR_PA_W-1:0] g_next_addr = {
    g_base, level_index(gpa_page[5*INDEX_W-1:0], g_level), 3'b000
  };
  assign g_pte_addr = (g_level == g_top) ? g_root_addr : g_next_addr;

  // g-stage input range of 41, 50 or 59 bits
  reg gpa_fits;

  always @* begin
    case (g_top)
      LEVEL_2: gpa_fits = ~|gpa_page[`GCR_VPN_W-1:2*INDEX_W+ROOT_INDEX_W];
      LEVEL_3: gpa_fits = ~|gpa_page[`GCR_VPN_W-1:3*INDEX_W+ROOT_INDEX_W];
      default: gpa_fits = 1'b1;
    endcase
  end

  assign gpa_in_range = gpa_fits;

  // sizes
  assign s1_leaf_size = leaf_size(s1_level, pte_napot);
  wire [`GCR_SIZE_W-1:0] g_leaf_size = leaf_size(g_level, pte_napot);
  assign g_size = (s1_size < g_leaf_size && kind_vs) ? s1_size : g_leaf_size;
  // a napot first-stage leaf over a 4 KiB g page is kept as its own page only
  wire g_leaf_4k = (g_level == LEVEL_0) && !pte_napot;
  wire s1_napot_split = (s1_size == `GCR_SIZE_64K) && g_leaf_4k;
  assign g_s1size = !kind_vs ? g_leaf_size : (s1_napot_split ? `GCR_SIZE_4K : s1_size);

endmodule
