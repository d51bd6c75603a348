`include "gcr_defs.vh"

module gcr_walk_pos #(
    parameter COUNT_W = 6
) (
    input wire clk,
    input wire rst,

    // start of a walk: its page, modes and roots
    input  wire                    accept,
    input  wire [  `GCR_VPN_W-1:0] req_vpn,
    input  wire [ `GCR_MODE_W-1:0] req_s1_mode,
    input  wire [  `GCR_PPN_W-1:0] req_s1_root,
    input  wire [ `GCR_MODE_W-1:0] req_g_mode,
    input  wire [  `GCR_PPN_W-1:0] req_g_root,
    input  wire [ `GCR_KIND_W-1:0] kind,
    output wire [  `GCR_VPN_W-1:0] vpn,
    output wire [`GCR_LEVEL_W-1:0] s1_top,
    output wire [`GCR_LEVEL_W-1:0] g_top,
    output wire                    g_bare,

    // steps chosen by the walk state machine
    input wire       start,
    input wire       read_issued,
    input wire [3:0] step,
    input wire [3:0] res_step,

    // the pte under check, its first-stage checks and walk-cache answers
    // bits 9:8 and the reserved and pbmt fields are checked elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_PTE_WIDTH-1:0] pte,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                      first_pass,
    input wire [  `GCR_LEVEL_W-1:0] slook_level,
    input wire                      slook_global,
    input wire                      slook_gmxr,
    input wire [    `GCR_PPN_W-1:0] slook_ppn,
    input wire [  `GCR_LEVEL_W-1:0] glook_level,
    input wire [    `GCR_PPN_W-1:0] glook_ppn,

    // walk position
    output wire                    two_stage,
    output wire                    pad_due,
    output wire                    gpa_in_range,
    output wire [             1:0] phase,
    output wire [`GCR_LEVEL_W-1:0] s1_level,
    output wire [`GCR_LEVEL_W-1:0] g_level,
    output wire [  `GCR_VPN_W-1:0] gpa_page,
    output wire                    gpa_final,
    output wire [   `GCR_PA_W-1:0] rd_addr,
    output wire                    s1_pass,

    // g-stage leaf of the current vs pte page
    output wire [   `GCR_PA_W-1:0] gleaf_addr,
    output wire [`GCR_LEVEL_W-1:0] gleaf_level,

    // walk-cache inserts
    output wire [`GCR_LEVEL_W-1:0] sins_level,
    output wire                    sins_global,
    output wire                    sins_gmxr,
    output wire [  `GCR_PPN_W-1:0] sins_ppn,
    output wire [ `GCR_VPN_W-10:0] gins_prefix,
    output wire [`GCR_LEVEL_W-1:0] gins_level,
    output wire [  `GCR_PPN_W-1:0] gins_ppn,

    // result
    input  wire [`GCR_XRES_W-1:0] res,
    output reg  [`GCR_XRES_W-1:0] res_next
);

  // what the outstanding read fetches
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PH_S1 = 2'd0;
  localparam [PHASE_W-1:0] PH_G = 2'd1;
  localparam [PHASE_W-1:0] PH_PAD = 2'd2;

  // one position step per cycle, and the result step, encoded as in gcr_walk
  localparam [3:0] STEP_S1_ROOT = 4'd1;
  localparam [3:0] STEP_S1_CACHE = 4'd2;
  localparam [3:0] STEP_S1_DOWN = 4'd3;
  localparam [3:0] STEP_G_ROOT = 4'd4;
  localparam [3:0] STEP_G_CACHE = 4'd5;
  localparam [3:0] STEP_G_DOWN = 4'd6;
  localparam [3:0] STEP_GPA_REQUEST = 4'd7;
  localparam [3:0] STEP_GPA_S1_PTE = 4'd8;
  localparam [3:0] STEP_GPA_S1_LEAF = 4'd9;
  localparam [3:0] STEP_READ_S1 = 4'd10;
  localparam [3:0] STEP_READ_G = 4'd11;
  localparam [3:0] STEP_READ_G_LEAF = 4'd12;
  localparam [3:0] STEP_READ_PAD = 4'd13;
  localparam [3:0] RES_GPF = 4'd1;
  localparam [3:0] RES_AF = 4'd2;
  localparam [3:0] RES_AF_UPDATE = 4'd3;
  localparam [3:0] RES_PF = 4'd4;
  localparam [3:0] RES_S1_LEAF = 4'd5;
  localparam [3:0] RES_S1_IMPLW = 4'd6;
  localparam [3:0] RES_S1_DONE = 4'd7;
  localparam [3:0] RES_G_ABIT = 4'd8;
  localparam [3:0] RES_G_FINAL = 4'd9;
  localparam [3:0] RES_RETRY = 4'd10;

  localparam PREFIX_W = `GCR_VPN_W - 9;
  localparam GPA_W = `GCR_GPA_W;

  // request copy
  reg  [  `GCR_VPN_W-1:0] vpn_reg;
  reg  [`GCR_LEVEL_W-1:0] s1_top_reg;
  reg  [  `GCR_PPN_W-1:0] s1_root_reg;
  reg  [`GCR_LEVEL_W-1:0] g_top_reg;
  reg                     g_bare_reg;
  reg  [  `GCR_PPN_W-1:0] g_root_reg;

  // position
  reg  [     PHASE_W-1:0] phase_reg;
  reg  [     PHASE_W-1:0] phase_next;
  reg  [`GCR_LEVEL_W-1:0] s1_level_reg;
  reg  [`GCR_LEVEL_W-1:0] s1_level_next;
  reg  [  `GCR_PPN_W-1:0] s1_base_reg;
  reg  [  `GCR_PPN_W-1:0] s1_base_next;
  reg                     s1_global_reg;
  reg                     s1_global_next;
  reg                     s1_gmxr_reg;
  reg                     s1_gmxr_next;
  reg  [       GPA_W-1:0] gpa_reg;
  reg  [       GPA_W-1:0] gpa_next;
  reg                     gpa_final_reg;
  reg                     gpa_final_next;
  reg  [`GCR_LEVEL_W-1:0] g_level_reg;
  reg  [`GCR_LEVEL_W-1:0] g_level_next;
  reg  [  `GCR_PPN_W-1:0] g_base_reg;
  reg  [  `GCR_PPN_W-1:0] g_base_next;
  reg  [   `GCR_PA_W-1:0] rd_addr_reg;
  reg  [   `GCR_PA_W-1:0] rd_addr_next;
  reg  [     COUNT_W-1:0] rd_count_reg;
  reg                     s1_pass_reg;
  reg  [   `GCR_PA_W-1:0] gleaf_addr_reg;
  reg  [`GCR_LEVEL_W-1:0] gleaf_level_reg;
  reg  [`GCR_LEVEL_W-1:0] sins_level_reg;
  reg                     sins_global_reg;
  reg                     sins_gmxr_reg;
  reg  [  `GCR_PPN_W-1:0] sins_ppn_reg;
  reg  [    PREFIX_W-1:0] gins_prefix_reg;
  reg  [`GCR_LEVEL_W-1:0] gins_level_reg;
  reg  [  `GCR_PPN_W-1:0] gins_ppn_reg;

  wire                    kind_vs = (kind == `GCR_KIND_VS);
  wire                    kind_g = (kind == `GCR_KIND_G);

  // pte fields
  wire [  `GCR_PPN_W-1:0] pte_ppn = pte[`GCR_PTE_PPN];
  wire                    pte_r = pte[`GCR_PTE_R];
  wire                    pte_w = pte[`GCR_PTE_W];
  wire                    pte_x = pte[`GCR_PTE_X];
  wire                    pte_u = pte[`GCR_PTE_U];
  wire                    pte_g = pte[`GCR_PTE_G];
  wire                    pte_a = pte[`GCR_PTE_A];
  wire                    pte_d = pte[`GCR_PTE_D];
  wire                    pte_n = pte[`GCR_PTE_N];

  assign gpa_page = gpa_reg[GPA_W-1:12];

  // modes, levels and pte addresses
  wire [     COUNT_W-1:0] full_count;
  wire [`GCR_LEVEL_W-1:0] req_s1_top;
  wire [`GCR_LEVEL_W-1:0] req_g_top;
  wire                    req_g_bare;
  wire [   `GCR_PA_W-1:0] s1_pte_addr;
  wire [   `GCR_PA_W-1:0] g_pte_addr;
  wire [  `GCR_PPN_W-1:0] s1_leaf_page;
  wire [  `GCR_PPN_W-1:0] g_leaf_page;
  wire [ `GCR_SIZE_W-1:0] s1_leaf_size;
  wire [ `GCR_SIZE_W-1:0] g_size;
  wire [ `GCR_SIZE_W-1:0] g_s1size;

  gcr_walk_addr #(
      .COUNT_W(COUNT_W)
  ) u_addr (
      .req_s1_mode (req_s1_mode),
      .req_g_mode  (req_g_mode),
      .req_s1_top  (req_s1_top),
      .req_g_top   (req_g_top),
      .req_g_bare  (req_g_bare),
      .kind        (kind),
      .s1_top      (s1_top_reg),
      .g_top       (g_top_reg),
      .g_bare      (g_bare_reg),
      .vpn         (vpn_reg),
      .gpa_page    (gpa_page),
      .s1_level    (s1_level_reg),
      .s1_base     (s1_base_reg),
      .g_level     (g_level_reg),
      .g_base      (g_base_reg),
      .pte_ppn     (pte_ppn),
      .pte_napot   (pte_n),
      .s1_size     (res[`GCR_XRES_S1SIZE]),
      .two_stage   (two_stage),
      .full_count  (full_count),
      .s1_pte_addr (s1_pte_addr),
      .g_pte_addr  (g_pte_addr),
      .gpa_in_range(gpa_in_range),
      .s1_leaf_page(s1_leaf_page),
      .g_leaf_page (g_leaf_page),
      .s1_leaf_size(s1_leaf_size),
      .g_size      (g_size),
      .g_s1size    (g_s1size)
  );

  // a guest-page fault carries the offset of its gpa in the ppn field
  wire [`GCR_PPN_W-1:0] gpf_offset = {{(`GCR_PPN_W - 12) {1'b0}}, gpa_reg[11:0]};

  // first-stage pointer
  always @* begin
    s1_level_next  = s1_level_reg;
    s1_base_next   = s1_base_reg;
    s1_global_next = s1_global_reg;
    s1_gmxr_next   = s1_gmxr_reg;

    case (step)
      STEP_S1_ROOT: begin
        s1_level_next = s1_top_reg;
        s1_base_next  = s1_root_reg;
      end
      STEP_S1_CACHE: begin
        s1_level_next  = slook_level - 1'b1;
        s1_base_next   = slook_ppn;
        s1_global_next = slook_global;
        s1_gmxr_next   = slook_gmxr;
      end
      STEP_S1_DOWN: begin
        s1_level_next  = s1_level_reg - 1'b1;
        s1_base_next   = pte_ppn;
        s1_global_next = s1_global_reg || pte_g;
      end
      default: begin
      end
    endcase

    // a table page readable only through gmxr marks what is cached below it
    if (step == STEP_READ_G_LEAF) begin
      s1_gmxr_next = s1_gmxr_reg || !pte_r;
    end

    if (start) begin
      s1_global_next = 1'b0;
      s1_gmxr_next   = 1'b0;
    end
  end

  // g-stage pointer
  always @* begin
    g_level_next = g_level_reg;
    g_base_next  = g_base_reg;

    case (step)
      STEP_G_ROOT: begin
        g_level_next = g_top_reg;
        g_base_next  = g_root_reg;
      end
      STEP_G_CACHE: begin
        g_level_next = glook_level - 1'b1;
        g_base_next  = glook_ppn;
      end
      STEP_G_DOWN: begin
        g_level_next = g_level_reg - 1'b1;
        g_base_next  = pte_ppn;
      end
      default: begin
      end
    endcase
  end

  // gpa under g-stage translation
  always @* begin
    gpa_next       = gpa_reg;
    gpa_final_next = gpa_final_reg;

    case (step)
      STEP_GPA_REQUEST: begin
        gpa_next       = {vpn_reg, 12'h000};
        gpa_final_next = 1'b1;
      end
      STEP_GPA_S1_PTE: begin
        gpa_next       = {{(GPA_W - `GCR_PA_W) {1'b0}}, s1_pte_addr};
        gpa_final_next = 1'b0;
      end
      STEP_GPA_S1_LEAF: begin
        gpa_next       = {{(GPA_W - `GCR_PPN_W - 12) {1'b0}}, s1_leaf_page, 12'h000};
        gpa_final_next = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // read address
  always @* begin
    rd_addr_next = rd_addr_reg;
    phase_next   = phase_reg;

    case (step)
      STEP_READ_S1: begin
        rd_addr_next = s1_pte_addr;
        phase_next   = PH_S1;
      end
      STEP_READ_G: begin
        rd_addr_next = g_pte_addr;
        phase_next   = PH_G;
      end
      STEP_READ_G_LEAF: begin
        rd_addr_next = {g_leaf_page, gpa_reg[11:0]};
        phase_next   = PH_S1;
      end
      STEP_READ_PAD: begin
        phase_next = PH_PAD;
      end
      default: begin
      end
    endcase

    // padding target of a walk that ends before its first read
    if (start) begin
      rd_addr_next = two_stage || kind_g ? {g_root_reg[`GCR_PPN_W-1:2], 14'h0000} : {s1_root_reg, 12'h000};
    end
  end

  // result assembly
  always @* begin
    res_next = res;

    // status ok, 4 KiB at both stages, no flags
    if (start) begin
      res_next = {`GCR_XRES_W{1'b0}};
    end

    case (res_step)
      RES_GPF: begin
        res_next[`GCR_XRES_STATUS]  = `GCR_ST_GPF;
        res_next[`GCR_XRES_PPN]     = gpf_offset;
        res_next[`GCR_XRES_GPAGE]   = gpa_page;
        res_next[`GCR_XRES_IMPL]    = !gpa_final_reg;
        res_next[`GCR_XRES_S1VALID] = gpa_final_reg && kind_vs;
      end

      // an a/d update that fails is reported as a bus error on the ordinary read
      RES_AF, RES_AF_UPDATE: begin
        res_next[`GCR_XRES_STATUS]  = `GCR_ST_AF;
        res_next[`GCR_XRES_S1VALID] = (phase_reg == PH_G) && gpa_final_reg && kind_vs;
        if (res_step == RES_AF_UPDATE && phase_reg == PH_S1) begin
          res_next[`GCR_XRES_S1PERM] = {`GCR_S1PERM_W{1'b0}};
          res_next[`GCR_XRES_S1SIZE] = `GCR_SIZE_4K;
        end
      end

      RES_PF: begin
        res_next[`GCR_XRES_STATUS] = `GCR_ST_PF;
      end

      RES_S1_LEAF, RES_S1_IMPLW, RES_S1_DONE: begin
        res_next[`GCR_XRES_S1PERM] = {
          pte_d, pte_a, s1_global_reg || pte_g, pte_u, pte_x, pte_w, pte_r
        };
        res_next[`GCR_XRES_S1SIZE] = s1_leaf_size;
        res_next[`GCR_XRES_S1VALID] = 1'b1;
        if (res_step == RES_S1_IMPLW) begin
          // the implicit write of the vs leaf is denied at the g stage
          res_next[`GCR_XRES_STATUS]  = `GCR_ST_GPF;
          res_next[`GCR_XRES_PPN]     = gpf_offset;
          res_next[`GCR_XRES_GPAGE]   = gpa_page;
          res_next[`GCR_XRES_IMPL]    = 1'b1;
          res_next[`GCR_XRES_IMPLW]   = 1'b1;
          res_next[`GCR_XRES_S1PERM]  = {`GCR_S1PERM_W{1'b0}};
          res_next[`GCR_XRES_S1SIZE]  = `GCR_SIZE_4K;
          res_next[`GCR_XRES_S1VALID] = 1'b0;
        end else if (res_step == RES_S1_DONE && kind_vs) begin
          // a vs leaf with a clear a bit ends a two-stage walk before the g stage
          res_next[`GCR_XRES_PPN]   = s1_leaf_page;
          res_next[`GCR_XRES_SIZE]  = s1_leaf_size;
          res_next[`GCR_XRES_GPERM] = two_stage ? {`GCR_GPERM_W{1'b0}} : {`GCR_GPERM_W{1'b1}};
          res_next[`GCR_XRES_GPAGE] = {{(`GCR_VPN_W - `GCR_PPN_W) {1'b0}}, s1_leaf_page};
        end else if (res_step == RES_S1_DONE) begin
          res_next[`GCR_XRES_PPN]  = s1_leaf_page;
          res_next[`GCR_XRES_SIZE] = s1_leaf_size;
        end
      end

      // the implicit read passes but for its a bit
      RES_G_ABIT: begin
        res_next[`GCR_XRES_STATUS] = `GCR_ST_GPF;
        res_next[`GCR_XRES_PPN]    = gpf_offset;
        res_next[`GCR_XRES_GPAGE]  = gpa_page;
        res_next[`GCR_XRES_IMPL]   = 1'b1;
        res_next[`GCR_XRES_ABIT]   = 1'b1;
      end

      RES_G_FINAL: begin
        res_next[`GCR_XRES_PPN]    = g_leaf_page;
        res_next[`GCR_XRES_SIZE]   = g_size;
        res_next[`GCR_XRES_S1SIZE] = g_s1size;
        res_next[`GCR_XRES_GPERM]  = {pte_d, pte_a, pte_u, pte_x, pte_w, pte_r};
        res_next[`GCR_XRES_GPAGE]  = gpa_page;
      end

      // a retry keeps only the flags of an implicit access
      RES_RETRY: begin
        res_next                   = {`GCR_XRES_W{1'b0}};
        res_next[`GCR_XRES_IMPLW]  = res[`GCR_XRES_IMPLW];
        res_next[`GCR_XRES_ABIT]   = res[`GCR_XRES_ABIT];
        res_next[`GCR_XRES_URETRY] = 1'b1;
      end

      default: begin
      end
    endcase
  end

  always @(posedge clk) begin
    if (accept) begin
      vpn_reg     <= req_vpn;
      s1_top_reg  <= req_s1_top;
      s1_root_reg <= req_s1_root;
      g_top_reg   <= req_g_top;
      g_bare_reg  <= req_g_bare;
      g_root_reg  <= req_g_root;
    end
  end

  // reads of this walk, which a constant-time walk pads up to its full count
  always @(posedge clk) begin
    if (rst || start) begin
      rd_count_reg <= {COUNT_W{1'b0}};
    end else if (read_issued) begin
      rd_count_reg <= rd_count_reg + 1'b1;
    end
  end

  // walk data
  always @(posedge clk) begin
    phase_reg     <= phase_next;
    s1_level_reg  <= s1_level_next;
    s1_base_reg   <= s1_base_next;
    s1_global_reg <= s1_global_next;
    s1_gmxr_reg   <= s1_gmxr_next;
    gpa_reg       <= gpa_next;
    gpa_final_reg <= gpa_final_next;
    g_level_reg   <= g_level_next;
    g_base_reg    <= g_base_next;
    rd_addr_reg   <= rd_addr_next;
  end

  // an access that the first-stage leaf refuses updates no final g-stage leaf
  always @(posedge clk) begin
    if (start) begin
      s1_pass_reg <= 1'b1;
    end else if (res_step == RES_S1_LEAF || res_step == RES_S1_IMPLW || res_step == RES_S1_DONE) begin
      s1_pass_reg <= first_pass;
    end
  end

  always @(posedge clk) begin
    if (step == STEP_READ_G_LEAF) begin
      gleaf_addr_reg  <= rd_addr_reg;
      gleaf_level_reg <= g_level_reg;
    end
  end

  // walk-cache inserts, taken on each pointer read
  always @(posedge clk) begin
    if (step == STEP_S1_DOWN) begin
      sins_level_reg  <= s1_level_reg;
      sins_global_reg <= s1_global_reg || pte_g;
      sins_gmxr_reg   <= s1_gmxr_reg;
      sins_ppn_reg    <= pte_ppn;
    end
    if (step == STEP_G_DOWN) begin
      gins_prefix_reg <= gpa_page[`GCR_VPN_W-1:9];
      gins_level_reg  <= g_level_reg;
      gins_ppn_reg    <= pte_ppn;
    end
  end

  assign vpn = vpn_reg;
  assign s1_top = s1_top_reg;
  assign g_top = g_top_reg;
  assign g_bare = g_bare_reg;

  assign phase = phase_reg;
  assign s1_level = s1_level_reg;
  assign g_level = g_level_reg;
  assign gpa_final = gpa_final_reg;
  assign pad_due = rd_count_reg < full_count;
  assign rd_addr = rd_addr_reg;
  assign s1_pass = s1_pass_reg;
  assign gleaf_addr = gleaf_addr_reg;
  assign gleaf_level = gleaf_level_reg;

  assign sins_level = sins_level_reg;
  assign sins_global = sins_global_reg;
  assign sins_gmxr = sins_gmxr_reg;
  assign sins_ppn = sins_ppn_reg;
  assign gins_prefix = gins_prefix_reg;
  assign gins_level = gins_level_reg;
  assign gins_ppn = gins_ppn_reg;

endmodule
