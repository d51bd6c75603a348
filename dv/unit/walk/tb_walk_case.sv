`include "gcr_defs.vh"

module tb_walk_case #(
  parameter int NWALKERS    = 6,
  parameter int NDOMAINS    = 16,
  parameter int PWC_ENTRIES = 64,
  parameter int CASE_ID     = 0
) (
  input  logic clk,
  input  int   seed,
  input  int   scale,
  input  int   only_case,
  input  logic start,
  output logic done,
  output int   errors
);

  localparam int NW = NWALKERS;
  localparam int MAX_LATENCY = 200;
  localparam int MIN_LATENCY = 40;

  // status, kind and pte bits
  localparam int ST_OK = 0;
  localparam int ST_PF = 1;
  localparam int ST_GPF = 2;
  localparam int ST_AF = 3;
  localparam int KIND_S = 0;
  localparam int KIND_VS = 1;
  localparam int KIND_G = 2;
  localparam int V = 0, R = 1, W = 2, X = 3, U = 4, G = 5, A = 6, D = 7, N = 63;

  // page sizes, smallest first
  localparam int SZ_4K = 0;
  localparam int SZ_64K = 1;
  localparam int SZ_2M = 2;
  localparam int SZ_1G = 3;
  localparam int SZ_512G = 4;
  localparam int NSIZES = 5;

  // phases
  localparam int PH_WARM = 0;
  localparam int PH_MIXED = 1;
  localparam int PH_HITS = 2;
  localparam int PH_FENCE = 3;
  localparam int PH_RESET = 4;
  localparam int PH_END = 5;

  // same bit order as a walk result
  typedef struct packed {
    logic        uretry;
    logic        abit;
    logic        implw;
    logic        s1valid;
    logic        implicit;
    logic [46:0] gpage;
    logic [5:0]  gperm;
    logic [6:0]  s1perm;
    logic [2:0]  s1size;
    logic [2:0]  size;
    logic [43:0] ppn;
    logic [1:0]  status;
  } res_t;

  typedef struct {
    int          kind;
    int          dom;
    logic [15:0] asid;
    logic [13:0] vmid;
    int          s1levels;
    int          glevels;
    logic [43:0] s1root;
    logic [43:0] groot;
    int          group;
    int          ggroup;
    logic [46:0] hot[4];
  } space_t;

  typedef struct {
    int          sp;
    logic [46:0] vpn;
    bit          gmxr;
    bit          ct;
    logic [1:0]  bank;
    logic [2:0]  entry;
  } walk_t;

  typedef struct {
    int          id;
    logic [55:0] addr;
    longint      due;
  } read_t;

  // ---------------------------------------------------------------------
  // dut
  logic                          rst;
  logic [NW-1:0]                 s_walk_valid;
  logic [NW-1:0]                 s_walk_ready;
  logic [NW*`GCR_WREQ_W-1:0]     s_walk_req;
  logic [NW-1:0]                 m_wres_valid;
  logic [NW-1:0]                 m_wres_ready;
  logic [NW*`GCR_WRES_W-1:0]     m_wres;
  logic                          arvalid;
  logic                          arready;
  logic [2:0]                    arid;
  logic [55:0]                   araddr;
  logic [7:0]                    arlen;
  logic [2:0]                    arsize;
  logic [1:0]                    arburst;
  logic [2:0]                    arprot;
  logic                          rvalid;
  logic                          rready;
  logic [2:0]                    rid;
  logic [63:0]                   rdata;
  logic [1:0]                    rresp;
  logic                          rlast;
  logic                          arlock;
  logic                          awvalid;
  logic                          wvalid;
  logic                          fence_valid;
  logic [`GCR_FENCE_W-1:0]       fence;
  logic                          dflush_valid;
  logic [NDOMAINS-1:0]           dflush;

  gcr_walkers #(
    .NWALKERS   (NWALKERS),
    .NDOMAINS   (NDOMAINS),
    .PWC_ENTRIES(PWC_ENTRIES)
  ) u_dut (
    .clk               (clk),
    .rst               (rst),
    .s_walk_valid      (s_walk_valid),
    .s_walk_ready      (s_walk_ready),
    .s_walk_req        (s_walk_req),
    .m_wres_valid      (m_wres_valid),
    .m_wres_ready      (m_wres_ready),
    .m_wres            (m_wres),
    .m_axi_arvalid     (arvalid),
    .m_axi_arready     (arready),
    .m_axi_arid        (arid),
    .m_axi_araddr      (araddr),
    .m_axi_arlen       (arlen),
    .m_axi_arsize      (arsize),
    .m_axi_arburst     (arburst),
    .m_axi_arprot      (arprot),
    .m_axi_rvalid      (rvalid),
    .m_axi_rready      (rready),
    .m_axi_rid         (rid),
    .m_axi_rdata       (rdata),
    .m_axi_rresp       (rresp),
    .m_axi_rlast       (rlast),
    .m_axi_arlock      (arlock),
    .m_axi_awvalid     (awvalid),
    .m_axi_awready     (1'b1),
    .m_axi_wvalid      (wvalid),
    .m_axi_wready      (1'b1),
    .m_axi_bvalid      (1'b0),
    .m_axi_bid         (3'd0),
    .m_axi_bresp       (2'b00),
    .flush_fence_valid (fence_valid),
    .flush_fence       (fence),
    .flush_domain_valid(dflush_valid),
    .flush_domains     (dflush)
  );

  // ---------------------------------------------------------------------
  // random numbers (xorshift64*, one stream per case)
  longint unsigned rng;

  function automatic longint unsigned rnd();
    rng ^= rng >> 12;
    rng ^= rng << 25;
    rng ^= rng >> 27;
    return rng * 64'h2545F4914F6CDD1D;
  endfunction

  function automatic int range(int lo, int hi);
    return lo + int'(rnd() % longint'(hi - lo + 1));
  endfunction

  function automatic bit chance(int permille);
    return int'(rnd() % 1000) < permille;
  endfunction

  // ---------------------------------------------------------------------
  // memory, bus-error map and allocators
  logic [63:0] mem[longint unsigned];
  logic [1:0]  errmap[longint unsigned];
  logic [43:0] next_table_page;
  logic [43:0] next_region[5];
  int          fault_permille;
  int          gfault_permille;
  int          leaf_permille;
  int          napot_permille;

  function automatic logic [43:0] alloc_page();
    logic [43:0] page = next_table_page;
    next_table_page += 44'(range(1, 3));
    return page;
  endfunction

  // a fresh system-physical region for a g-stage leaf of the given level
  function automatic logic [43:0] alloc_region(int level);
    logic [43:0] page;
    if (level == 0) return alloc_page();
    page = next_region[level];
    next_region[level] += 44'(1) << (9 * level);
    return page;
  endfunction

  function automatic logic [43:0] pte_ppn(logic [63:0] pte);
    return pte[53:10];
  endfunction

  // sixteen fresh system pages, aligned for a NAPOT g leaf
  function automatic logic [43:0] alloc_napot();
    logic [43:0] page = (next_table_page + 44'hf) & ~44'hf;
    next_table_page = page + 44'd16;
    return page;
  endfunction

  function automatic logic [63:0] make_pte(logic [43:0] ppn, logic [7:0] flags);
    return {10'b0, ppn, 2'b0, flags};
  endfunction

  function automatic bit malformed(logic [63:0] pte);
    return !pte[V] || (pte[W] && !pte[R]) || pte[60:54] != 0 || pte[62:61] != 0;
  endfunction

  // Svnapot: N is allowed only on a level-0 leaf with ppn[3:0] = 1000 (a 64 KiB page)
  function automatic bit napot_reserved(logic [63:0] pte, int level);
    return pte[N] && (!(pte[R] || pte[X]) || level != 0 || pte[13:10] != 4'b1000);
  endfunction

  // page-number bits that a leaf takes from the page translated
  function automatic logic [43:0] leaf_mask(logic [63:0] pte, int level);
    if (pte[N]) return 44'hf;
    return (44'(1) << (9 * level)) - 1;
  endfunction

  // ---------------------------------------------------------------------
  // spaces: address spaces of kind S, VS and G with their roots
  space_t spaces[$];
  int     ngroups;
  logic [43:0] gpa_region[int];
  logic [63:0] kernel_top[int];
  bit          safe_build;
  bit          protected_slot[longint unsigned];
  int     gpa_region_used[int];

  // guest pages below the g-stage range, and those a first-stage pte can name
  function automatic longint gpa_limit_pages(int glevels);
    return longint'(1) << (9 * glevels + 2);
  endfunction

  function automatic longint gpa_pages_below(int glevels);
    return glevels >= 5 ? longint'(1) << 44 : gpa_limit_pages(glevels);
  endfunction

  // a fresh guest-physical table page of a g group
  function automatic logic [43:0] alloc_gpa_page(int ggroup);
    int r = range(0, 3);
    logic [43:0] page = gpa_region[ggroup*4+r] + 44'(gpa_region_used[ggroup*4+r]);
    gpa_region_used[ggroup*4+r] += range(1, 2);
    return page;
  endfunction

  function automatic logic [7:0] leaf_perm();
    case (range(0, 4))
      0: return 8'b0000_0010;
      1: return 8'b0000_0110;
      2: return 8'b0000_1000;
      3: return 8'b0000_1010;
      default: return 8'b0000_1110;
    endcase
  endfunction

  // a low ppn bit of a superpage, often the lowest or the highest one
  function automatic int misaligned_bit(int level);
    case (range(0, 2))
      0: return 0;
      1: return 9 * level - 1;
      default: return range(0, 9 * level - 1);
    endcase
  endfunction

  // new first-stage pte for an unwritten slot
  function automatic logic [63:0] make_s1_pte(int si, int level, bit kernel, bit top, output bit bus_error);
    space_t sp = spaces[si];
    logic [63:0] pte;
    logic [43:0] ppn;
    logic [7:0] flags;
    bit leaf;
    bit napot = 0;
    int fault;
    bus_error = 0;
    fault = chance(fault_permille) ? range(0, 10) : -1;
    leaf = (level == 0) || chance(leaf_permille);
    if (fault == 5 || fault == 9) leaf = 0;
    if (fault == 6 || fault == 7) leaf = 1;
    if (fault == 9 && level > 0) fault = 0;
    if (fault == 6 && level == 0) fault = 7;
    if (fault == 5 && level == 0) fault = 9;
    if (fault == 10 && (sp.kind != KIND_VS || sp.glevels >= 5)) fault = 0;
    if (fault == 8 && top && kernel) fault = 0;
    if (leaf) begin
      flags = leaf_perm() | 8'h41;  // V, A
      if (chance(500)) flags[U] = 1;
      if (chance(500)) flags[D] = 1;
      if (chance(kernel ? 500 : 100)) flags[G] = 1;
      if (sp.kind == KIND_S) begin
        ppn = rnd();
      end else if (chance(30) && sp.glevels < 5) begin
        ppn = 44'(gpa_limit_pages(sp.glevels)) | 44'(rnd() % 64'h1000);
      end else if (chance(500)) begin
        ppn = gpa_region[sp.ggroup*4+range(0, 3)] + 44'(range(0, 4095));
      end else begin
        ppn = 44'(rnd() % gpa_pages_below(sp.glevels));
      end
      ppn &= ~((44'(1) << (9 * level)) - 1);
      if (fault == 6) ppn |= 44'(1) << misaligned_bit(level);
      if (fault == 7) flags[A] = 0;
      if (level == 0 && (fault < 0 || fault == 7 || fault == 8) && chance(napot_permille)) begin
        ppn[3:0] = 4'b1000;
        napot = 1;
      end
      // a reserved N on a level-0 leaf: any ppn[3:0] but 1000
      if (fault == 4 && level == 0 && ppn[3:0] == 4'b1000) ppn[3:0] = 4'(range(0, 7) * 2 + 1);
    end else begin
      flags = 8'h01;
      if (kernel && (top || chance(300))) flags[G] = 1;
      if (fault == 10) begin
        ppn = 44'(gpa_limit_pages(sp.glevels)) + 44'(rnd() % 64'h100000);
      end else begin
        ppn = (sp.kind == KIND_S) ? alloc_page() : alloc_gpa_page(sp.ggroup);
      end
      if (fault == 5) flags |= (range(0, 2) == 0) ? 8'h10 : (range(0, 1) ? 8'h40 : 8'h80);
    end
    pte = make_pte(ppn, flags);
    case (fault)
      0: pte[V] = 0;
      1: begin
        pte[R] = 0;
        pte[W] = 1;
      end
      2: pte[54+range(0, 6)] = 1;
      3: pte[62:61] = 2'(range(1, 3));
      4: pte[N] = 1;
      8: bus_error = 1;
      default: ;
    endcase
    if (napot) pte[N] = 1;
    return pte;
  endfunction

  // new g-stage pte for an unwritten slot
  function automatic logic [63:0] make_g_pte(int level, bit wide, output bit bus_error);
    logic [63:0] pte;
    logic [43:0] ppn;
    logic [7:0] flags;
    bit leaf;
    bit napot = 0;
    int fault;
    bus_error = 0;
    fault = (chance(gfault_permille) && !safe_build) ? range(0, 13) : -1;
    if (fault > 11) fault = 10;
    leaf = (level == 0) || chance(150);
    if (fault == 5 || fault == 11) leaf = (level == 0 && fault == 5);
    if (fault >= 6 && fault <= 9) leaf = 1;
    if (fault == 6 && level == 0) fault = 7;
    if (leaf) begin
      flags = ((chance(900) || safe_build) ? (leaf_perm() | 8'h02) : 8'h08) | 8'h51;  // V, U, A
      if (chance(500)) flags[D] = 1;
      if (fault == 9) flags[R] = 0;
      if (fault == 9) flags[W] = 0;
      if (fault == 9) flags[X] = 1;
      if (level == 0 && fault != 4 && chance(napot_permille)) begin
        ppn = alloc_napot() | 44'b1000;
        napot = 1;
      end else begin
        ppn = alloc_region(level);
      end
      if (fault == 4 && level == 0 && ppn[3:0] == 4'b1000) ppn[3:0] = 4'(range(0, 7) * 2 + 1);
      if (fault == 6) ppn |= 44'(1) << misaligned_bit(level);
      if (fault == 7) flags[A] = 0;
      if (fault == 8) flags[U] = 0;
    end else begin
      flags = 8'h01;
      if (fault == 5) flags |= (range(0, 2) == 0) ? 8'h10 : (range(0, 1) ? 8'h40 : 8'h80);
      ppn = alloc_page();
    end
    pte = make_pte(ppn, flags);
    case (fault)
      0: pte[V] = 0;
      1: begin
        pte[R] = 0;
        pte[W] = 1;
      end
      2: pte[54+range(0, 6)] = 1;
      3: pte[62:61] = 2'(range(1, 3));
      4: pte[N] = 1;
      10: bus_error = 1;
      default: ;
    endcase
    if (napot) pte[N] = 1;
    return pte;
  endfunction

  // build the g-stage path of a gpa; the system-physical address when it maps
  function automatic bit g_build(int si, logic [58:0] gpa, output logic [55:0] spa);
    space_t sp = spaces[si];
    int levels = sp.glevels;
    int width = 14 + 9 * sp.glevels;
    logic [55:0] table_addr;
    logic [55:0] slot;
    logic [63:0] pte;
    logic [43:0] mask;
    longint unsigned index;
    bit bus_error;
    spa = '0;
    if ((gpa >> width) != 0) return 0;
    table_addr = {sp.groot[43:2], 2'b00, 12'h000};
    for (int level = levels - 1; level >= 0; level--) begin
      index = (gpa >> (12 + 9 * level)) & ((level == levels - 1) ? 64'h7ff : 64'h1ff);
      slot = table_addr + 56'(index * 8);
      if (errmap.exists(slot >> 3)) return 0;
      if (!mem.exists(slot >> 3)) begin
        pte = make_g_pte(level, sp.glevels > 3, bus_error);
        if (bus_error) begin
          errmap[slot>>3] = chance(500) ? 2'b10 : 2'b11;
          return 0;
        end
        mem[slot>>3] = pte;
      end
      pte = mem[slot>>3];
      if (malformed(pte) || napot_reserved(pte, level)) return 0;
      if (!pte[R] && !pte[X]) begin
        if (pte[A] || pte[D] || pte[U] || level == 0) return 0;
        table_addr = {pte_ppn(pte), 12'h000};
        continue;
      end
      mask = (44'(1) << (9 * level)) - 1;
      if ((pte_ppn(pte) & mask) != 0) return 0;
      mask = leaf_mask(pte, level);
      spa = {(pte_ppn(pte) & ~mask) | (44'(gpa[58:12]) & mask), gpa[11:0]};
      return 1;
    end
    return 0;
  endfunction

  // build the first-stage path of a vpn (and the g-stage paths it needs)
  function automatic void s1_build(int si, logic [46:0] vpn);
    space_t sp = spaces[si];
    int levels = sp.s1levels;
    bit kernel = vpn[9*levels-1];
    logic [55:0] table_addr = {sp.s1root, 12'h000};
    logic [55:0] slot;
    logic [55:0] spa;
    logic [55:0] other;
    logic [63:0] pte;
    logic [43:0] mask;
    logic [43:0] page;
    bit bus_error;
    for (int level = levels - 1; level >= 0; level--) begin
      slot = table_addr + 56'(vpn[9*level+:9]) * 8;
      spa = slot;
      if (sp.kind == KIND_VS && !g_build(si, slot, spa)) return;
      if (errmap.exists(spa >> 3)) return;
      if (!mem.exists(spa >> 3) && kernel && level == levels - 1 &&
          kernel_top.exists(sp.group * 512 + int'(vpn[9*level+:9]))) begin
        // a root built late (or moved by a g-stage change) gets the group's kernel entry
        mem[spa>>3] = kernel_top[sp.group*512+int'(vpn[9*level+:9])];
      end else if (!mem.exists(spa >> 3)) begin
        pte = make_s1_pte(si, level, kernel, level == levels - 1, bus_error);
        if (bus_error) begin
          errmap[spa>>3] = chance(500) ? 2'b10 : 2'b11;
          return;
        end
        mem[spa>>3] = pte;
        // kernel half: the same top-level entry in every root of the group
        if (kernel && level == levels - 1) begin
          kernel_top[sp.group*512+int'(vpn[9*level+:9])] = pte;
          foreach (spaces[o]) begin
            if (o != si && spaces[o].group == sp.group) begin
              other = {spaces[o].s1root, 12'h000} + 56'(vpn[9*level+:9]) * 8;
              if (sp.kind == KIND_S || g_build(o, other, other)) begin
                if (!mem.exists(other >> 3) && !errmap.exists(other >> 3)) mem[other>>3] = pte;
              end
            end
          end
        end
      end
      pte = mem[spa>>3];
      if (malformed(pte) || napot_reserved(pte, level)) return;
      if (pte[R] || pte[X]) begin
        mask = leaf_mask(pte, level);
        page = (pte_ppn(pte) & ~mask) | (44'(vpn) & mask);
        if (sp.kind == KIND_VS) void'(g_build(si, {page, 12'h000}, spa));
        return;
      end
      if (pte[A] || pte[D] || pte[U]) return;
      table_addr = {pte_ppn(pte), 12'h000};
    end
  endfunction

  // ---------------------------------------------------------------------
  // reference walk, from the privileged specification
  logic [55:0] m_reads[$];
  bit          m_read_g[$];
  int          m_read_level[$];
  int          m_err_pos;
  bit          m_ovr_valid;
  logic [55:0] m_ovr_addr;
  logic [63:0] m_ovr_data;

  function automatic bit m_read(logic [55:0] addr, bit g_stage, int level, output logic [63:0] data);
    int position = m_reads.size();
    m_reads.push_back(addr);
    m_read_g.push_back(g_stage);
    m_read_level.push_back(level);
    data = '0;
    if (position == m_err_pos || errmap.exists(addr >> 3)) return 0;
    if (m_ovr_valid && m_ovr_addr == addr) data = m_ovr_data;
    else if (mem.exists(addr >> 3)) data = mem[addr>>3];
    return 1;
  endfunction

  // G-stage translation, every access as U mode; implicit: a VS-stage pte read. A walk
  // that no update serves stops at a final leaf with A clear and returns it; an implicit
  // read that passes but for A faults with the a-bit flag.
  function automatic int m_gstage(space_t sp, bit gmxr, logic [58:0] gpa, bit implicit,
                                  output logic [55:0] spa, output int gsize,
                                  output logic [63:0] leaf, output bit abit);
    int levels = sp.glevels;
    int gpa_bits = 14 + 9 * sp.glevels;
    logic [55:0] a;
    logic [63:0] pte;
    logic [43:0] mask;
    longint unsigned vpn_i;
    spa = '0;
    gsize = SZ_4K;
    leaf = '0;
    abit = 0;
    if ((gpa >> gpa_bits) != 0) return ST_GPF;
    a = {sp.groot[43:2], 2'b00, 12'h000};
    for (int i = levels - 1; i >= 0; i--) begin
      vpn_i = (gpa >> (12 + 9 * i)) & ((i == levels - 1) ? 64'h7ff : 64'h1ff);
      if (!m_read(a + 56'(vpn_i * 8), 1, i, pte)) return ST_AF;
      if (!pte[V] || (!pte[R] && pte[W]) || pte[60:54] != 0 || pte[62:61] != 0) return ST_GPF;
      if (!pte[R] && !pte[X]) begin
        if (pte[A] || pte[D] || pte[U] || pte[N]) return ST_GPF;
        a = {pte[53:10], 12'h000};
        continue;
      end
      // a NAPOT leaf is a level-0 leaf with ppn[3:0] = 1000; the GPA gives bits 15:12
      if (pte[N] && (i != 0 || pte[13:10] != 4'b1000)) return ST_GPF;
      mask = (44'(1) << (9 * i)) - 1;
      if (i > 0 && (pte[53:10] & mask) != 0) return ST_GPF;
      if (!pte[U]) return ST_GPF;
      if (implicit && !(pte[R] || (pte[X] && gmxr))) return ST_GPF;
      if (implicit && !pte[A]) begin
        abit = 1;
        return ST_GPF;
      end
      if (pte[N]) mask = 44'hf;
      spa = {(pte[53:10] & ~mask) | (44'(gpa[58:12]) & mask), gpa[11:0]};
      gsize = pte[N] ? SZ_64K : (i == 0 ? SZ_4K : i + 1);
      leaf = pte;
      return ST_OK;
    end
    return ST_GPF;
  endfunction

  function automatic res_t m_walk(walk_t w);
    space_t sp = spaces[w.sp];
    res_t res = '0;
    int levels = sp.s1levels;
    logic [55:0] a;
    logic [55:0] pte_addr;
    logic [58:0] gpa;
    logic [55:0] spa;
    logic [63:0] pte;
    logic [63:0] gleaf;
    logic [43:0] mask;
    logic [43:0] page;
    int gsize;
    int s1size;
    int st;
    bit abit;
    bit global_path = 0;
    m_reads.delete();
    m_read_g.delete();
    m_read_level.delete();
    if (sp.kind == KIND_G) begin
      gpa = {w.vpn, 12'h000};
      st = m_gstage(sp, w.gmxr, gpa, 0, spa, gsize, gleaf, abit);
      res.status = 2'(st);
      if (st == ST_GPF) res.gpage = w.vpn;
      if (st == ST_OK) begin
        res.ppn = spa[55:12];
        res.size = 3'(gsize);
        res.s1size = 3'(gsize);
        res.gperm = {gleaf[D], gleaf[A], gleaf[U], gleaf[X], gleaf[W], gleaf[R]};
        res.gpage = w.vpn;
      end
      return res;
    end
    a = {sp.s1root, 12'h000};
    for (int i = levels - 1; i >= 0; i--) begin
      pte_addr = a + 56'(w.vpn[9*i+:9]) * 8;
      if (sp.kind == KIND_VS) begin
        st = m_gstage(sp, w.gmxr, 59'(pte_addr), 1, spa, gsize, gleaf, abit);
        if (st != ST_OK) begin
          res.status = 2'(st);
          if (st == ST_GPF) begin
            // the gpa of an implicit fault is the pte's own address
            res.gpage = 47'(pte_addr[55:12]);
            res.ppn = 44'(pte_addr[11:0]);
            res.implicit = 1;
            res.abit = abit;
          end
          return res;
        end
        pte_addr = spa;
      end
      if (!m_read(pte_addr, 0, i, pte)) begin
        res.status = ST_AF;
        return res;
      end
      if (!pte[V] || (!pte[R] && pte[W]) || pte[60:54] != 0 || pte[62:61] != 0) begin
        res.status = ST_PF;
        return res;
      end
      if (!pte[R] && !pte[X]) begin
        if (pte[A] || pte[D] || pte[U] || pte[N]) begin
          res.status = ST_PF;
          return res;
        end
        // a global pointer makes every mapping below it global
        global_path |= pte[G];
        a = {pte[53:10], 12'h000};
        continue;
      end
      mask = (44'(1) << (9 * i)) - 1;
      if ((i > 0 && (pte[53:10] & mask) != 0) || (pte[N] && (i != 0 || pte[13:10] != 4'b1000))) begin
        res.status = ST_PF;
        return res;
      end
      // a NAPOT leaf takes bits 3:0 of its page number from the VA
      if (pte[N]) mask = 44'hf;
      page = (pte[53:10] & ~mask) | (44'(w.vpn) & mask);
      s1size = pte[N] ? SZ_64K : (i == 0 ? SZ_4K : i + 1);
      res.s1perm = {pte[D], pte[A], pte[G] | global_path, pte[U], pte[X], pte[W], pte[R]};
      res.s1size = 3'(s1size);
      res.s1valid = 1;
      if (sp.kind == KIND_S) begin
        res.ppn = page;
        res.size = 3'(s1size);
        return res;
      end
      if (!pte[A]) begin
        // a VS leaf with A clear ends the walk; the final gpa is not translated
        res.ppn = page;
        res.size = 3'(s1size);
        res.gpage = 47'(page);
        return res;
      end
      gpa = 59'({page, 12'h000});
      st = m_gstage(sp, w.gmxr, gpa, 0, spa, gsize, gleaf, abit);
      res.status = 2'(st);
      if (st == ST_GPF) res.gpage = gpa[58:12];
      if (st == ST_OK) begin
        res.ppn = spa[55:12];
        // the smaller page; a NAPOT first-stage leaf at an effective 4 KiB counts as 4 KiB
        res.size = 3'(gsize < s1size ? gsize : s1size);
        if (pte[N] && res.size == SZ_4K) res.s1size = SZ_4K;
        res.gperm = {gleaf[D], gleaf[A], gleaf[U], gleaf[X], gleaf[W], gleaf[R]};
        res.gpage = gpa[58:12];
      end
      return res;
    end
    res.status = ST_PF;
    return res;
  endfunction

  function automatic int full_count(walk_t w);
    space_t sp = spaces[w.sp];
    int s1 = sp.s1levels;
    int g = sp.glevels;
    if (sp.kind == KIND_S) return s1;
    if (sp.kind == KIND_G) return g;
    return s1 * (g + 1) + g;
  endfunction

  // ---------------------------------------------------------------------
  // fence filter on a walk context, the address ignored
  function automatic bit fence_matches(logic [`GCR_FENCE_W-1:0] f, walk_t w);
    space_t sp = spaces[w.sp];
    bit hit;
    bit asid_ok = !f[`GCR_FENCE_ASV] || f[`GCR_FENCE_ASID] == sp.asid;
    case (f[`GCR_FENCE_TYPE])
      `GCR_FENCE_SFENCE: hit = sp.kind == KIND_S && asid_ok;
      `GCR_FENCE_VVMA: hit = sp.kind == KIND_VS && f[`GCR_FENCE_VMID] == sp.vmid && asid_ok;
      `GCR_FENCE_GVMA:
      hit = sp.kind != KIND_S && (!f[`GCR_FENCE_VMV] || f[`GCR_FENCE_VMID] == sp.vmid);
      default: hit = 0;
    endcase
    return hit && (!f[`GCR_FENCE_DONLY] || f[`GCR_FENCE_DOM] == sp.dom);
  endfunction

  // ---------------------------------------------------------------------
  // per-walker bookkeeping
  bit          busy[NW];
  bit          offered[NW];
  walk_t       cur[NW];
  walk_t       next_walk[NW];
  logic [55:0] plan[NW][$];
  logic [55:0] seen[NW][$];
  int          cursor[NW];
  int          reads_total[NW];
  bit          fenced[NW];
  bit          saw_mod[NW];
  int          err_pos[NW];
  res_t        exp_accept[NW];
  bit          result_waiting[NW];

  // axi slave
  read_t       pending[$];
  bit          r_busy;

  // stimulus state
  int          phase;
  int          phase_issued;
  int          phase_target;
  int          focus[5];
  longint      cycle;
  int          history_sp[$];
  logic [46:0] history_vpn[$];
  bit          mod_active;
  longint      mod_fence_cycle;
  longint      window_end;
  logic [55:0] mod_addr;
  logic [63:0] mod_old;
  logic [`GCR_FENCE_W-1:0] mod_fence;
  longint      next_event;
  int          reset_countdown;
  int          resets_left;
  bit          reset_pending;
  bit          after_reset;

  // coverage
  int cov_status[3][4];
  int cov_ct[3];
  int cov_pwc_short;
  int cov_fenced;
  int cov_old_seen;
  int cov_err_injected;
  int cov_implicit;
  int cov_s1valid_gpf;
  int cov_s1valid_af;
  int cov_mods;
  int cov_resets;
  int cov_first_cycle;
  int cov_size[NSIZES];
  int cov_napot_combo[NSIZES][NSIZES];
  int cov_withdrawn;
  int cov_pad_errors;
  int cov_restart_new;
  int cov_a_stop[3];
  int cov_abit;

  function automatic void fail(string what);
    errors++;
    $error("case %0d (NWALKERS=%0d PWC_ENTRIES=%0d NDOMAINS=%0d) cycle %0d: %s", CASE_ID, NWALKERS,
           PWC_ENTRIES, NDOMAINS, cycle, what);
  endfunction

  function automatic string res_text(res_t r);
    return $sformatf("st=%0d ppn=%011h size=%0d s1size=%0d s1perm=%07b gperm=%06b gpage=%010h impl=%0d s1v=%0d abit=%0d",
                     r.status, r.ppn, r.size, r.s1size, r.s1perm, r.gperm, r.gpage, r.implicit, r.s1valid, r.abit);
  endfunction

  function automatic void dump_reads(int wi);
    string line = "  plan:";
    for (int k = 0; k < plan[wi].size(); k++) line = {line, $sformatf(" %014h", plan[wi][k])};
    line = {line, "\n  seen:"};
    for (int k = 0; k < seen[wi].size(); k++) line = {line, $sformatf(" %014h", seen[wi][k])};
    $display("%s", line);
  endfunction

  function automatic string walk_text(walk_t w);
    space_t sp = spaces[w.sp];
    return $sformatf("space %0d kind=%0d dom=%0d asid=%0h vmid=%0h s1levels=%0d glevels=%0d vpn=%010h gmxr=%0d ct=%0d",
                     w.sp, sp.kind, sp.dom, sp.asid, sp.vmid, sp.s1levels, sp.glevels, w.vpn, w.gmxr, w.ct);
  endfunction

  // ---------------------------------------------------------------------
  // stimulus
  function automatic void make_spaces();
    int ndom = NDOMAINS < 5 ? NDOMAINS : 5;
    int doms[$];
    int d;
    space_t sp;
    spaces.delete();
    ngroups = 0;
    while (doms.size() < ndom) begin
      d = range(0, NDOMAINS - 1);
      if (!(d inside {doms})) doms.push_back(d);
    end
    foreach (doms[k]) begin
      // kind S: three address spaces sharing a kernel half
      sp = '{default: 0};
      sp.kind = KIND_S;
      sp.dom = doms[k];
      sp.s1levels = range(3, 5);
      sp.group = ngroups++;
      sp.ggroup = -1;
      // address spaces of a group use the same hot spots, so their tags are told apart
      for (int h = 0; h < 4; h++) sp.hot[h] = 47'(rnd());
      for (int a = 1; a <= 3; a++) begin
        sp.asid = 16'(a);
        sp.vmid = 14'(rnd());
        sp.s1root = alloc_page();
        sp.groot = 44'(rnd());
        spaces.push_back(sp);
      end
      // two guests, each with one g-stage table and two VS address spaces
      for (int vm = 1; vm <= 2; vm++) begin
        space_t gs;
        int gg = ngroups++;
        gs = '{default: 0};
        gs.kind = KIND_G;
        gs.dom = doms[k];
        gs.vmid = 14'(vm);
        gs.asid = 16'(rnd());
        gs.glevels = range(3, 5);
        // the second guest's g-stage tables sit at the top of the physical space, so
        // every bit of the root ppn reaches a pte address
        if (vm == 2) next_table_page = next_table_page | 44'h800_0000_0000;
        gs.groot = (alloc_page() + 44'd4) & ~44'd3;
        next_table_page = gs.groot + 44'd4;
        gs.ggroup = gg;
        gs.group = -1;
        for (int r = 0; r < 4; r++) begin
          gpa_region[gg*4+r] = 44'(rnd() % (gpa_pages_below(gs.glevels) - 64'h2000)) & ~44'h1ff;
          gpa_region_used[gg*4+r] = 0;
        end
        for (int h = 0; h < 4; h++) gs.hot[h] = 47'(gpa_region[gg*4+h] + 44'(range(0, 511)));
        spaces.push_back(gs);
        sp = gs;
        sp.kind = KIND_VS;
        sp.s1levels = range(3, 5);
        sp.group = ngroups++;
        for (int h = 0; h < 4; h++) sp.hot[h] = 47'(rnd());
        for (int a = 1; a <= 2; a++) begin
          sp.asid = 16'(a);
          sp.s1root = alloc_gpa_page(gg);
          spaces.push_back(sp);
        end
      end
    end
    // Guest roots are mapped readable and never changed, as a hypervisor keeps them. A
    // walk may skip its own root through a global pointer cached by another address space.
    safe_build = 1;
    foreach (spaces[s]) begin
      logic [55:0] spa;
      int level;
      logic [63:0] leaf;
      bit abit;
      if (spaces[s].kind == KIND_VS) begin
        void'(g_build(s, {spaces[s].s1root, 12'h000}, spa));
        m_reads.delete();
        m_err_pos = -1;
        m_ovr_valid = 0;
        if (m_gstage(spaces[s], 0, {spaces[s].s1root, 12'h000}, 1, spa, level, leaf, abit) != ST_OK) begin
          fail($sformatf("space %0d: guest root not mapped", s));
        end
        foreach (m_reads[k]) protected_slot[m_reads[k]>>3] = 1;
      end
    end
    safe_build = 0;
  endfunction

  function automatic logic [3:0] mode_of(int levels);
    return levels == 5 ? `GCR_MODE_SV57 : (levels == 4 ? `GCR_MODE_SV48 : `GCR_MODE_SV39);
  endfunction

  // canonical vpn of a space, mostly near one of its hot spots
  function automatic logic [46:0] pick_vpn(int si);
    space_t sp = spaces[si];
    logic [46:0] vpn;
    int hot_permille = (phase == PH_HITS) ? 950 : 700;
    vpn = chance(hot_permille) ? sp.hot[range(0, 3)] + 47'(range(0, phase == PH_HITS ? 63 : 2047)) : 47'(rnd());
    if (sp.kind == KIND_G) begin
      if (sp.glevels == 3) return {18'b0, vpn[28:0]};
      if (sp.glevels == 4) return {9'b0, vpn[37:0]};
      return vpn;
    end
    if (sp.s1levels == 3) return {{20{vpn[26]}}, vpn[26:0]};
    if (sp.s1levels == 4) return {{11{vpn[35]}}, vpn[35:0]};
    return {{2{vpn[44]}}, vpn[44:0]};
  endfunction

  function automatic void build(walk_t w);
    logic [55:0] spa;
    if (spaces[w.sp].kind == KIND_G) void'(g_build(w.sp, {w.vpn, 12'h000}, spa));
    else s1_build(w.sp, w.vpn);
  endfunction

  function automatic walk_t new_walk();
    walk_t w;
    int pick = range(0, 99);
    int si;
    if (phase == PH_HITS) begin
      si = focus[range(0, 4)];
    end else do begin
      si = range(0, spaces.size() - 1);
    end while (!((phase == PH_WARM && spaces[si].kind == KIND_S) || (phase != PH_WARM &&
        ((pick < 40 && spaces[si].kind == KIND_S) || (pick >= 40 && pick < 75 && spaces[si].kind == KIND_VS) ||
         (pick >= 75 && spaces[si].kind == KIND_G)))));
    w.sp = si;
    w.vpn = pick_vpn(si);
    w.gmxr = chance(300);
    w.ct = (phase != PH_WARM) && chance(200);
    w.bank = 2'(rnd());
    w.entry = 3'(rnd());
    build(w);
    history_sp.push_back(si);
    history_vpn.push_back(w.vpn);
    return w;
  endfunction

  function automatic logic [`GCR_WREQ_W-1:0] pack_req(walk_t w);
    space_t sp = spaces[w.sp];
    logic [`GCR_WREQ_W-1:0] req = '0;
    req[`GCR_CTX_VPN] = w.vpn;
    req[`GCR_CTX_KIND] = 2'(sp.kind);
    req[`GCR_CTX_ASID] = sp.asid;
    req[`GCR_CTX_VMID] = sp.vmid;
    req[`GCR_CTX_DOM] = 4'(sp.dom);
    req[`GCR_CTX_GMXR] = w.gmxr;
    req[`GCR_CTX_S1MODE] = (sp.kind == KIND_G) ? `GCR_MODE_BARE : mode_of(sp.s1levels);
    req[`GCR_CTX_S1PPN] = sp.s1root;
    req[`GCR_CTX_GMODE] = (sp.kind == KIND_S) ? 4'(rnd()) : mode_of(sp.glevels);
    req[`GCR_CTX_GPPN] = sp.groot;
    req[`GCR_WREQ_CT] = w.ct;
    req[`GCR_WREQ_BANK] = w.bank;
    req[`GCR_WREQ_ENTRY] = w.entry;
    return req;
  endfunction

  // a random fence, or the one that covers a changed slot of space si
  function automatic logic [`GCR_FENCE_W-1:0] make_fence(int si, bit g_slot, bit kernel);
    logic [`GCR_FENCE_W-1:0] f = '0;
    space_t sp;
    if (si < 0) si = range(0, spaces.size() - 1);
    sp = spaces[si];
    f[`GCR_FENCE_AV] = chance(500);
    f[`GCR_FENCE_VPN] = 47'(rnd());
    f[`GCR_FENCE_ASID] = sp.asid;
    f[`GCR_FENCE_VMID] = sp.vmid;
    f[`GCR_FENCE_DOM] = 4'(sp.dom);
    f[`GCR_FENCE_DONLY] = chance(500);
    if (g_slot || sp.kind == KIND_G) begin
      f[`GCR_FENCE_TYPE] = `GCR_FENCE_GVMA;
      f[`GCR_FENCE_VMV] = chance(500);
      f[`GCR_FENCE_ASV] = chance(500);
    end else begin
      f[`GCR_FENCE_TYPE] = (sp.kind == KIND_S) ? `GCR_FENCE_SFENCE : `GCR_FENCE_VVMA;
      f[`GCR_FENCE_ASV] = !kernel && chance(500);
      f[`GCR_FENCE_VMV] = 1;
    end
    return f;
  endfunction

  // rewrite one written slot on a previous walk path
  function automatic void start_mod();
    int h = range(0, history_sp.size() - 1);
    int busy_list[$];
    walk_t w;
    res_t r;
    int k;
    int tries;
    space_t sp;
    logic [63:0] pte;
    bit bus_error;
    bit kernel;
    w.sp = history_sp[h];
    w.vpn = history_vpn[h];
    // mostly a slot on the path of a walk in flight
    // a walker holding its result first, so the fence meets a finished walk
    foreach (busy[i]) if (busy[i] && m_wres_valid[i]) busy_list.push_back(i);
    if (busy_list.size() == 0 || chance(500)) foreach (busy[i]) if (busy[i]) busy_list.push_back(i);
    if (busy_list.size() > 0 && chance(700)) begin
      h = busy_list[range(0, busy_list.size() - 1)];
      w.sp = cur[h].sp;
      w.vpn = cur[h].vpn;
    end
    w.gmxr = 1;
    sp = spaces[w.sp];
    m_err_pos = -1;
    m_ovr_valid = 0;
    r = m_walk(w);
    kernel = (sp.kind != KIND_G) && w.vpn[9*sp.s1levels-1];
    for (tries = 0; tries < 8; tries++) begin
      k = range(0, m_reads.size() - 1);
      if (!mem.exists(m_reads[k] >> 3) || protected_slot.exists(m_reads[k] >> 3)) continue;
      // kernel top-level entries are copied in every root, so they stay
      if (!m_read_g[k] && kernel && m_read_level[k] == sp.s1levels - 1) continue;
      break;
    end
    if (tries == 8) return;
    mod_addr = m_reads[k];
    mod_old = mem[mod_addr>>3];
    if (m_read_g[k]) pte = make_g_pte(m_read_level[k], sp.glevels > 3, bus_error);
    else pte = make_s1_pte(w.sp, m_read_level[k], kernel, 0, bus_error);
    if (bus_error) pte[V] = 0;
    mem[mod_addr>>3] = pte;
    // walks in flight or offered finish on tables that are built out
    foreach (busy[i]) begin
      if (busy[i]) build(cur[i]);
      if (offered[i]) build(next_walk[i]);
    end
    mod_active = 1;
    mod_fence_cycle = cycle + range(0, 5);
    mod_fence = make_fence(w.sp, m_read_g[k], kernel);
    cov_mods++;
    foreach (busy[i]) if (busy[i]) saw_mod[i] = 1;
  endfunction

  // ---------------------------------------------------------------------
  // result check
  function automatic bit subsequence(logic [55:0] a[$], logic [55:0] b[$], int skip);
    int j = 0;
    for (int i = skip; i < a.size(); i++) begin
      while (j < b.size() && b[j] != a[i]) j++;
      if (j == b.size()) return 0;
      j++;
    end
    return 1;
  endfunction

  function automatic bit ct_sequence(logic [55:0] a[$], logic [55:0] b[$], int skip, int count);
    if (a.size() - skip != count || b.size() == 0 || b.size() > count) return 0;
    for (int i = 0; i < count; i++) begin
      if (a[i+skip] != b[i < b.size() ? i : b.size() - 1]) return 0;
    end
    return 1;
  endfunction

  function automatic void check_result(int wi, logic [`GCR_WRES_W-1:0] raw);
    res_t got = raw[`GCR_WRES_XRES];
    walk_t w = cur[wi];
    res_t now_exp;
    res_t old_exp;
    logic [55:0] now_plan[$];
    bit in_window = mod_active || cycle <= window_end;
    space_t sp = spaces[w.sp];

    if (raw[`GCR_WRES_BANK] != w.bank || raw[`GCR_WRES_ENTRY] != w.entry) begin
      fail($sformatf("walker %0d: bank/entry %0d/%0d, expected %0d/%0d", wi, raw[`GCR_WRES_BANK],
                     raw[`GCR_WRES_ENTRY], w.bank, w.entry));
    end

    if (!fenced[wi] && !saw_mod[wi]) begin
      m_err_pos = err_pos[wi];
      m_ovr_valid = 0;
      now_exp = m_walk(w);
      if (got != now_exp) begin
        fail($sformatf("walker %0d %s\n  got      %s\n  expected %s", wi, walk_text(w), res_text(got),
                       res_text(now_exp)));
      end
      if (w.ct && reads_total[wi] != full_count(w)) begin
        fail($sformatf("walker %0d constant-time walk read %0d times, expected %0d (%s)", wi,
                       reads_total[wi], full_count(w), walk_text(w)));
      end
      if (!w.ct && reads_total[wi] < plan[wi].size()) cov_pwc_short++;
    end else begin
      m_err_pos = -1;
      m_ovr_valid = 0;
      now_exp = m_walk(w);
      now_plan = m_reads;
      if (saw_mod[wi] && in_window) begin
        m_ovr_valid = 1;
        m_ovr_addr = mod_addr;
        m_ovr_data = mod_old;
        old_exp = m_walk(w);
        m_ovr_valid = 0;
        if (got != now_exp && got != old_exp) begin
          fail($sformatf("walker %0d inside a table change %s\n  got %s\n  new %s\n  old %s", wi,
                         walk_text(w), res_text(got), res_text(now_exp), res_text(old_exp)));
        end
        if (got != now_exp) cov_old_seen++;
      end else begin
        if (got != now_exp) begin
          fail($sformatf("walker %0d after a fence %s\n  got      %s\n  expected %s", wi, walk_text(w),
                         res_text(got), res_text(now_exp)));
        end
        if (fenced[wi] && got == now_exp && now_exp != exp_accept[wi]) cov_restart_new++;
        if (w.ct) begin
          if (!ct_sequence(seen[wi], now_plan, 0, full_count(w)) &&
              !ct_sequence(seen[wi], now_plan, 1, full_count(w))) begin
            fail($sformatf("walker %0d constant-time reads after a restart: %0d, expected %0d (%s)", wi,
                           seen[wi].size(), full_count(w), walk_text(w)));
          end
        end else if (!subsequence(seen[wi], now_plan, 0) && !subsequence(seen[wi], now_plan, 1)) begin
          fail($sformatf("walker %0d reads after a restart leave the walk path (%s)", wi, walk_text(w)));
        end
      end
    end

    cov_status[sp.kind][got.status]++;
    if (w.ct) cov_ct[sp.kind]++;
    if (fenced[wi]) cov_fenced++;
    if (got.implicit) cov_implicit++;
    if (got.status == ST_GPF && got.s1valid) cov_s1valid_gpf++;
    if (got.status == ST_AF && got.s1valid) cov_s1valid_af++;
    // Leaves with A clear that end a walk without a fault, first stage or g stage. They are
    // rare here; the directed cases make each one.
    if (got.status == ST_OK && sp.kind != KIND_G && !got.s1perm[5]) cov_a_stop[sp.kind]++;
    if (got.status == ST_OK && sp.kind != KIND_S && got.s1perm[5] == (sp.kind == KIND_VS) && !got.gperm[4])
      cov_a_stop[KIND_G]++;
    if (got.abit) cov_abit++;
    if (got.status == ST_OK && got.size < NSIZES) begin
      cov_size[got.size]++;
      if (sp.kind == KIND_VS && got.s1size < NSIZES) cov_napot_combo[got.s1size][got.size]++;
    end
  endfunction

  // ---------------------------------------------------------------------
  // one read address seen on ar
  function automatic void on_read(int wi, logic [55:0] addr);
    int j;
    if (wi >= NW || !busy[wi]) begin
      fail($sformatf("read %014h with arid %0d of no walk", addr, wi));
      return;
    end
    seen[wi].push_back(addr);
    reads_total[wi]++;
    if (fenced[wi] || saw_mod[wi]) return;
    if (cur[wi].ct) begin
      if (plan[wi].size() == 0 || addr != plan[wi][cursor[wi] < plan[wi].size() ? cursor[wi] : plan[wi].size() - 1]) begin
        fail($sformatf("walker %0d constant-time read %0d at %014h, expected %014h (%s)", wi, cursor[wi], addr,
                       plan[wi].size() ? plan[wi][cursor[wi] < plan[wi].size() ? cursor[wi] : plan[wi].size() - 1] : 0,
                       walk_text(cur[wi])));
      end
      cursor[wi]++;
      return;
    end
    j = cursor[wi];
    while (j < plan[wi].size() && plan[wi][j] != addr) j++;
    if (j == plan[wi].size()) begin
      fail($sformatf("walker %0d read %014h off the walk path (%s) phase %0d", wi, addr, walk_text(cur[wi]), phase));
      dump_reads(wi);
      return;
    end
    cursor[wi] = j + 1;
  endfunction

  // ---------------------------------------------------------------------
  // phases
  function automatic void enter_phase(int p);
    phase = p;
    phase_issued = 0;
    case (p)
      PH_WARM: phase_target = 60 * scale;
      PH_MIXED: phase_target = 300 * scale;
      PH_HITS: phase_target = 150 * scale;
      PH_FENCE: phase_target = 250 * scale;
      PH_RESET: phase_target = 120 * scale;
      default: phase_target = 0;
    endcase
    fault_permille = (p == PH_WARM) ? 0 : 40;
    gfault_permille = (p == PH_WARM) ? 0 : 40;
    leaf_permille = 150;
    napot_permille = 200;
    resets_left = (p == PH_RESET) ? 4 : 0;
    // The hit phase stays on two address spaces of one S group, two of one VS group and
    // one G space, so walk-cache entries are reused and must be told apart by ASID.
    for (int k = 0; k < 3; k++) begin
      do focus[k] = range(0, spaces.size() - 1); while (spaces[focus[k]].kind != k);
    end
    for (int k = 3; k < 5; k++) begin
      do focus[k] = range(0, spaces.size() - 1);
      while (spaces[focus[k]].group != spaces[focus[k-3]].group || focus[k] == focus[k-3]);
    end
    reset_countdown = range(200, 2000);
  endfunction

  function automatic bit all_idle();
    foreach (busy[i]) if (busy[i] || offered[i]) return 0;
    return 1;
  endfunction

  function automatic void drop_all();
    foreach (busy[i]) begin
      busy[i] = 0;
      result_waiting[i] = 0;
    end
    pending.delete();
    r_busy = 0;
  endfunction

  // ---------------------------------------------------------------------
  // cycle loop
  initial begin
    errors = 0;
    done = 0;
    rst = 1;
    s_walk_valid = '0;
    s_walk_req = '0;
    m_wres_ready = '0;
    arready = 0;
    rvalid = 0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1;
    fence_valid = 0;
    fence = '0;
    dflush_valid = 0;
    dflush = '0;
  end

  always @(posedge clk) begin
    if (!start) begin
      rng = 64'h9E3779B97F4A7C15 ^ (longint'(seed) << 8) ^ longint'(CASE_ID + 1);
      cycle = 0;
      next_table_page = 44'h10000;
      next_region[0] = '0;
      next_region[1] = 44'h4000000000;
      next_region[2] = 44'h10000000000;
      next_region[3] = 44'h40000000000;
      next_region[4] = 44'h80000000000;
      foreach (busy[i]) begin
        busy[i] = 0;
        offered[i] = 0;
      end
      mod_active = 0;
      mod_fence_cycle = -1;
      window_end = -1;
      next_event = 0;
      after_reset = 0;
      reset_pending = 0;
      r_busy = 0;
      pending.delete();
    end else if (!done) begin
      if (only_case >= 0 && only_case != CASE_ID) done = 1;
      else step();
    end
  end

  task automatic step();
    int pick;
    cycle++;

    // reset in progress
    if (cycle == 1) begin
      make_spaces();
      enter_phase(PH_WARM);
      rst <= 1;
      return;
    end
    if (cycle < 6) return;
    if (cycle == 6) begin
      rst <= 0;
      after_reset = 1;
      return;
    end

    if (rst) begin
      if (s_walk_ready != '0 || m_wres_valid != '0 || rready || arvalid) fail("a port is ready or valid in reset");
      if (reset_pending) begin
        reset_pending = 0;
        // requests waiting through the reset go in the first cycle after it
        foreach (busy[i]) begin
          next_walk[i] = new_walk();
          offered[i] = 1;
          s_walk_valid[i] <= 1;
          s_walk_req[i*`GCR_WREQ_W+:`GCR_WREQ_W] <= pack_req(next_walk[i]);
        end
        return;
      end
      rst <= 0;
      after_reset = 1;
      return;
    end

    if (after_reset) begin
      after_reset = 0;
      foreach (offered[i]) begin
        if (offered[i]) begin
          if (!s_walk_ready[i]) fail($sformatf("walker %0d not ready in the first cycle after reset", i));
          else cov_first_cycle++;
        end
      end
    end

    // results; a result that drops without being taken was made stale by a fence
    for (int i = 0; i < NW; i++) begin
      if (result_waiting[i] && !m_wres_valid[i]) begin
        if (!fenced[i]) fail($sformatf("walker %0d withdrew its result without a fence", i));
        cov_withdrawn++;
      end
      result_waiting[i] = m_wres_valid[i] && !m_wres_ready[i];
      if (m_wres_valid[i] && m_wres_ready[i]) begin
        if (!busy[i]) fail($sformatf("walker %0d result without a walk", i));
        else check_result(i, m_wres[i*`GCR_WRES_W+:`GCR_WRES_W]);
        busy[i] = 0;
      end
    end

    // a fence applied in the previous cycle
    if (fence_valid) begin
      for (int i = 0; i < NW; i++) begin
        if (busy[i] && fence_matches(fence, cur[i])) begin
          fenced[i] = 1;
          seen[i].delete();
        end
      end
    end

    // walk requests taken
    for (int i = 0; i < NW; i++) begin
      if (s_walk_valid[i] && s_walk_ready[i]) begin
        busy[i] = 1;
        offered[i] = 0;
        cur[i] = next_walk[i];
        m_err_pos = -1;
        m_ovr_valid = 0;
        exp_accept[i] = m_walk(cur[i]);
        plan[i] = m_reads;
        seen[i].delete();
        cursor[i] = 0;
        reads_total[i] = 0;
        fenced[i] = 0;
        saw_mod[i] = mod_active;
        err_pos[i] = -1;
        phase_issued++;
      end
    end

    // axi: ar handshake, then r
    if (arvalid && arready) begin
      read_t rd;
      if (arlen != 0 || arsize != 3 || arburst != 1 || arprot != 3'b001) fail("ar attributes");
      rd.id = arid;
      rd.addr = araddr;
      rd.due = cycle + range(MIN_LATENCY, MAX_LATENCY);
      pending.push_back(rd);
      on_read(arid, araddr);
    end
    if (rvalid && rready) r_busy = 0;
    if (!rready) fail("rready low out of reset");
    // walks here are ordinary: no exclusive read and no write
    if (arvalid && arlock) fail("exclusive read from an ordinary walk");
    if (awvalid || wvalid) fail("write from an ordinary walk");

    // table changes and fences
    fence_valid <= 0;
    dflush_valid <= 0;
    if (mod_active && cycle >= mod_fence_cycle) begin
      fence_valid <= 1;
      fence <= mod_fence;
      mod_active = 0;
      window_end = cycle + 1;
    end else if (phase == PH_FENCE && !mod_active && cycle >= next_event && history_sp.size() > 0 &&
                 !restart_open()) begin
      // as in the shootdown unit, no new fence while a restarted walk is unfinished
      if (chance(600)) begin
        start_mod();
      end else begin
        fence_valid <= 1;
        fence <= make_fence(-1, chance(300), chance(300));
      end
      next_event = cycle + range(20, 400);
    end
    if (phase != PH_WARM && chance(4)) begin
      dflush_valid <= 1;
      dflush <= NDOMAINS'(rnd());
    end
    if (mod_active) foreach (busy[i]) if (busy[i]) saw_mod[i] = 1;

    // r channel: one due read at a time, any order across ids
    if (!r_busy) begin
      int due[$];
      foreach (pending[k]) if (pending[k].due <= cycle) due.push_back(k);
      rvalid <= 0;
      if (due.size() > 0) begin
        int k = due[range(0, due.size() - 1)];
        read_t rd = pending[k];
        logic [63:0] word = mem.exists(rd.addr >> 3) ? mem[rd.addr>>3] : 64'h0;
        logic [1:0] resp = errmap.exists(rd.addr >> 3) ? errmap[rd.addr>>3] : 2'b00;
        pending.delete(k);
        if (resp == 2'b00 && chance(500)) resp = 2'b01;
        if (rd.id < NW && phase == PH_MIXED && busy[rd.id] && err_pos[rd.id] < 0 && !fenced[rd.id] &&
            !saw_mod[rd.id] && chance((cur[rd.id].ct && cursor[rd.id] > plan[rd.id].size()) ? 200 : 25)) begin
          // transient bus error on this read of the walk; a padding read ignores it
          resp = chance(500) ? 2'b10 : 2'b11;
          if (cursor[rd.id] > plan[rd.id].size()) begin
            cov_pad_errors++;
          end else begin
            err_pos[rd.id] = cursor[rd.id] - 1;
            while (plan[rd.id].size() > err_pos[rd.id] + 1) void'(plan[rd.id].pop_back());
            cov_err_injected++;
          end
        end
        rvalid <= 1;
        rid <= 3'(rd.id);
        rdata <= word;
        rresp <= resp;
        r_busy = 1;
      end
    end else begin
      // held until rready
    end
    arready <= chance(750);

    // result backpressure
    for (int i = 0; i < NW; i++) m_wres_ready[i] <= chance(phase == PH_FENCE ? 400 : 700);

    // new walks
    for (int i = 0; i < NW; i++) begin
      if (s_walk_valid[i] && s_walk_ready[i]) s_walk_valid[i] <= 0;
      if (!busy[i] && !offered[i] && phase_issued + count_offered() < phase_target && chance(300)) begin
        next_walk[i] = new_walk();
        offered[i] = 1;
        s_walk_valid[i] <= 1;
        s_walk_req[i*`GCR_WREQ_W+:`GCR_WREQ_W] <= pack_req(next_walk[i]);
      end
    end

    // reset in mid-traffic
    if (phase == PH_RESET && resets_left > 0 && --reset_countdown <= 0) begin
      resets_left--;
      reset_countdown = range(300, 3000);
      cov_resets++;
      rst <= 1;
      reset_pending = 1;
      drop_all();
      foreach (offered[i]) offered[i] = 0;
      s_walk_valid <= '0;
      rvalid <= 0;
      fence_valid <= 0;
      return;
    end

    // next phase once every walk is back
    if (phase_issued >= phase_target && all_idle() && !mod_active) begin
      if (phase == PH_RESET && resets_left > 0) begin
        phase_target += 20;
      end else if (phase == PH_RESET) begin
        report();
        done = 1;
      end else begin
        enter_phase(phase + 1);
      end
    end
  endtask

  function automatic bit restart_open();
    foreach (busy[i]) if (busy[i] && fenced[i]) return 1;
    return 0;
  endfunction

  function automatic int count_offered();
    int n = 0;
    foreach (offered[i]) n += offered[i];
    return n;
  endfunction

  // ---------------------------------------------------------------------
  function automatic void need(bit ok, string what);
    if (!ok) fail($sformatf("coverage: %s never happened", what));
  endfunction

  function automatic void report();
    $display("case %0d (NWALKERS=%0d PWC_ENTRIES=%0d NDOMAINS=%0d): %0d cycles", CASE_ID, NWALKERS,
             PWC_ENTRIES, NDOMAINS, cycle);
    for (int k = 0; k < 3; k++) begin
      $display("  kind %0d: ok %0d pf %0d gpf %0d af %0d, constant-time %0d", k, cov_status[k][0],
               cov_status[k][1], cov_status[k][2], cov_status[k][3], cov_ct[k]);
    end
    $display("  sizes 4K %0d 64K %0d 2M %0d 1G %0d 512G %0d", cov_size[0], cov_size[1], cov_size[2], cov_size[3],
             cov_size[4]);
    $display("  VS 64K results: first-stage 64K %0d, 2M %0d, 1G %0d, 512G %0d", cov_napot_combo[SZ_64K][SZ_64K],
             cov_napot_combo[SZ_2M][SZ_64K], cov_napot_combo[SZ_1G][SZ_64K], cov_napot_combo[SZ_512G][SZ_64K]);
    $display("  walk-cache shortened %0d, implicit gpf %0d, final gpf %0d, final af %0d", cov_pwc_short,
             cov_implicit, cov_s1valid_gpf, cov_s1valid_af);
    $display("  bus errors injected %0d, fenced walks %0d, table changes %0d (old result %0d, new after restart %0d)",
             cov_err_injected, cov_fenced, cov_mods, cov_old_seen, cov_restart_new);
    $display("  resets %0d, first-cycle requests %0d, withdrawn results %0d, padding bus errors %0d", cov_resets,
             cov_first_cycle, cov_withdrawn, cov_pad_errors);
    $display("  leaves with A clear: S %0d, VS %0d, G %0d; implicit A faults %0d", cov_a_stop[0], cov_a_stop[1],
             cov_a_stop[2], cov_abit);
    for (int k = 0; k < 3; k++) begin
      need(cov_status[k][ST_OK] > 0, $sformatf("kind %0d success", k));
      need(cov_status[k][ST_AF] > 0, $sformatf("kind %0d access fault", k));
      need(cov_ct[k] > 0, $sformatf("kind %0d constant-time walk", k));
    end
    need(cov_status[KIND_S][ST_PF] > 0, "kind S page fault");
    need(cov_status[KIND_VS][ST_PF] > 0, "kind VS page fault");
    need(cov_status[KIND_VS][ST_GPF] > 0, "kind VS guest-page fault");
    need(cov_status[KIND_G][ST_GPF] > 0, "kind G guest-page fault");
    need(cov_implicit > 0, "implicit guest-page fault");
    need(cov_s1valid_gpf > 0, "final guest-page fault");
    need(cov_pwc_short > 0, "walk-cache hit");
    need(cov_fenced > 0, "fenced walk");
    need(cov_mods > 0, "table change");
    need(cov_restart_new > 0, "restarted walk that sees a changed table");
    need(cov_resets > 0, "reset in traffic");
    need(cov_first_cycle > 0, "request in the first cycle after reset");
    need(cov_pad_errors > 0, "bus error on a padding read");
    for (int s = 0; s < NSIZES; s++) need(cov_size[s] > 0, $sformatf("leaf size %0d", s));
    need(cov_napot_combo[SZ_64K][SZ_64K] > 0, "VS result of 64 KiB from a NAPOT first-stage leaf");
  endfunction

endmodule
