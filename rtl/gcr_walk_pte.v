`include "gcr_defs.vh"

module gcr_walk_pte (
    // bits 9:8 are left to software
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`GCR_PTE_WIDTH-1:0] pte,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `GCR_LEVEL_W-1:0] level,
    input  wire                      final_gpa,
    input  wire                      first_stage,
    input  wire                      gleaf_write,
    input  wire                      gmxr,
    input  wire [    `GCR_ACC_W-1:0] access,
    input  wire [   `GCR_PRIV_W-1:0] priv,
    input  wire                      sum,
    input  wire                      mxr,
    output wire                      leaf,
    output wire                      s1_fault,
    output wire                      g_fault,
    output wire                      first_pass,
    output wire                      first_ad,
    output wire                      gstage_ad,
    output wire                      recheck_ok
);

  // only the low bits of the page number take part in the alignment and napot checks
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_PPN_W-1:0] ppn = pte[`GCR_PTE_PPN];
  /* verilator lint_on UNUSEDSIGNAL */
  wire v = pte[`GCR_PTE_V];
  wire r = pte[`GCR_PTE_R];
  wire w = pte[`GCR_PTE_W];
  wire x = pte[`GCR_PTE_X];
  wire u = pte[`GCR_PTE_U];
  wire g = pte[`GCR_PTE_G];
  wire a = pte[`GCR_PTE_A];
  wire d = pte[`GCR_PTE_D];
  wire n = pte[`GCR_PTE_N];

  localparam [`GCR_LEVEL_W-1:0] LEVEL_0 = 3'd0;
  localparam [`GCR_LEVEL_W-1:0] LEVEL_1 = 3'd1;
  localparam [`GCR_LEVEL_W-1:0] LEVEL_2 = 3'd2;
  localparam [`GCR_LEVEL_W-1:0] LEVEL_3 = 3'd3;
  localparam [`GCR_LEVEL_W-1:0] LEVEL_4 = 3'd4;

  // checks common to both stages
  wire malformed = !v || (w && !r) || (|pte[`GCR_PTE_RSVD]) || (|pte[`GCR_PTE_PBMT]);
  wire misaligned = ((level == LEVEL_1) && (|ppn[8:0])) || ((level == LEVEL_2) && (|ppn[17:0])) ||
      ((level == LEVEL_3) && (|ppn[26:0])) || ((level == LEVEL_4) && (|ppn[35:0]));
  // n is reserved on a pointer, and on a leaf other than a level-0 one with ppn[3:0] = 1000
  wire napot_bad = (level != LEVEL_0) || (ppn[`GCR_NAPOT_BITS-1:0] != `GCR_NAPOT_PPN);
  wire pointer_bad = a || d || u || n || (level == LEVEL_0);
  // a clear a bit ends an ordinary walk at its leaf rather than faulting it
  wire leaf_bad = misaligned || (n && napot_bad);

  // g-stage extras: user page, and read permission for an implicit pte read
  wire g_read_ok = r || (x && gmxr);
  wire g_leaf_bad = leaf_bad || !u || (!final_gpa && !g_read_ok);

  assign leaf = r || x;
  assign s1_fault = malformed || (leaf ? leaf_bad : pointer_bad);
  assign g_fault = malformed || (leaf ? g_leaf_bad : pointer_bad);

  // permission checks of the request's own access
  wire first_fault;
  wire gstage_fault;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`GCR_CAUSE_W-1:0] cause_access;
  wire [`GCR_CAUSE_W-1:0] cause_page;
  wire [`GCR_CAUSE_W-1:0] cause_guest;
  /* verilator lint_on UNUSEDSIGNAL */

  gcr_l1perm u_perm (
      .access      (access),
      .priv        (priv),
      .sum         (sum),
      .mxr         (mxr),
      .gmxr        (gmxr),
      .check_first (1'b1),
      .check_gstage(1'b1),
      .s1perm      ({d, a, g, u, x, w, r}),
      .gperm       ({d, a, u, x, w, r}),
      .first_fault (first_fault),
      .gstage_fault(gstage_fault),
      .first_ad    (first_ad),
      .gstage_ad   (gstage_ad),
      .cause_access(cause_access),
      .cause_page  (cause_page),
      .cause_guest (cause_guest)
  );

  assign first_pass = !first_fault;

  // A changed pte seen at an exclusive read must be a leaf that passes the checks of its
  // level but for a and d. The g-stage leaf of a vs pte page is checked for the implicit write.
  wire recheck_pass = gleaf_write ? (u && w) :
      first_stage ? (!first_fault || first_ad) :
      !final_gpa ? (u && g_read_ok) : (!gstage_fault || gstage_ad);

  assign recheck_ok = leaf && !malformed && !leaf_bad && recheck_pass;

endmodule
