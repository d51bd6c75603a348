`include "gcr_defs.vh"

module gcr_l1rsp #(
    parameter LEAF_VA_W = 48
) (
    // translation result of an l2 response; the first-stage size only matters to fills
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_XRES_W-1:0] result,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   walk,

    // request saved in the mshr
    input wire [ `GCR_TAG_W-1:0] tag,
    input wire [  LEAF_VA_W-1:0] va,
    input wire [ `GCR_ACC_W-1:0] access,
    input wire [`GCR_PRIV_W-1:0] priv,
    input wire                   sum,
    input wire                   mxr,
    input wire                   gmxr,
    input wire [`GCR_KIND_W-1:0] kind,
    input wire [`GCR_MODE_W-1:0] gstage_mode,
    input wire                   adue,
    input wire                   gadue,
    input wire                   private_walk,

    // outcome
    output wire                   force_walk,
    output wire                   fill_ok,
    output reg  [`GCR_XRSP_W-1:0] rsp_word
);

  localparam OFFSET_W = 12;
  localparam GPA_PAD_W = `GCR_RSP_GPA_W - `GCR_GPA_W;

  wire [`GCR_STATUS_W-1:0] status;
  wire                     ok;
  wire                     first_fault;
  wire                     gstage_fault;
  wire                     first_ad;
  wire                     gstage_ad;
  wire [ `GCR_CAUSE_W-1:0] cause_access;
  wire [ `GCR_CAUSE_W-1:0] cause_page;
  wire [ `GCR_CAUSE_W-1:0] cause_guest;
  wire                     first_checked;

  assign status = result[`GCR_XRES_STATUS];
  assign ok     = status == `GCR_ST_OK;

  gcr_l1perm u_perm (
      .access      (access),
      .priv        (priv),
      .sum         (sum),
      .mxr         (mxr),
      .gmxr        (gmxr),
      .check_first (kind != `GCR_KIND_G),
      .check_gstage((kind != `GCR_KIND_S) & (gstage_mode != `GCR_MODE_BARE)),
      .s1perm      (result[`GCR_XRES_S1PERM]),
      .gperm       (result[`GCR_XRES_GPERM]),
      .first_fault (first_fault),
      .gstage_fault(gstage_fault),
      .first_ad    (first_ad),
      .gstage_ad   (gstage_ad),
      .cause_access(cause_access),
      .cause_page  (cause_page),
      .cause_guest (cause_guest)
  );

  // re-send reasons, first stage before g stage
  wire final_walk;
  wire first_update;
  wire gstage_update;
  wire gstage_no_gpa;
  wire implicit_update;
  wire update_retry;

  // the walk of a private request has already set what it could, so its result stands
  assign final_walk = walk & private_walk;

  // a store's d at the first stage is set even when the final g stage then faults
  assign first_update = (ok | (result[`GCR_XRES_S1VALID] & (status != `GCR_ST_PF))) & first_fault
                      & first_ad & adue & ~final_walk;
  assign gstage_update = ok & ~first_fault & gstage_fault & gstage_ad & gadue & ~final_walk;

  // a g-stage failure on an l2 hit has no gpa, so the walk is forced to get one
  assign gstage_no_gpa = ok & ~first_fault & gstage_fault & ~walk;

  assign implicit_update = (status == `GCR_ST_GPF) & result[`GCR_XRES_ABIT] & gadue & ~final_walk;
  assign update_retry = result[`GCR_XRES_URETRY];

  assign force_walk = first_update | gstage_update | gstage_no_gpa | implicit_update | update_retry;
  assign fill_ok    = ok & ~first_fault & ~gstage_fault;

  // the first-stage leaf of a walk that faulted in its final g stage is checked first
  assign first_checked = result[`GCR_XRES_S1VALID] & first_fault;

  // physical address, page offset bits taken from the va
  function [`GCR_PA_W-1:0] physical_address;
    input [`GCR_PPN_W-1:0] ppn;
    input [`GCR_SIZE_W-1:0] size;
    input [LEAF_VA_W-1:0] page_va;
    begin
      physical_address = {
        ppn[43:36],
        (size >= `GCR_SIZE_256T) ? page_va[47:39] : ppn[35:27],
        (size >= `GCR_SIZE_512G) ? page_va[38:30] : ppn[26:18],
        (size >= `GCR_SIZE_1G) ? page_va[29:21] : ppn[17:9],
        (size >= `GCR_SIZE_2M) ? page_va[20:16] : ppn[8:4],
        (size >= `GCR_SIZE_64K) ? page_va[15:12] : ppn[3:0],
        page_va[OFFSET_W-1:0]
      };
    end
  endfunction

  always @(*) begin
    rsp_word                = {`GCR_XRSP_W{1'b0}};
    rsp_word[`GCR_XRSP_TAG] = tag;
    case (status)
      `GCR_ST_OK: begin
        if (first_fault) begin
          rsp_word[`GCR_XRSP_FAULT] = 1'b1;
          rsp_word[`GCR_XRSP_CAUSE] = cause_page;
        end else if (gstage_fault) begin
          rsp_word[`GCR_XRSP_FAULT] = 1'b1;
          rsp_word[`GCR_XRSP_CAUSE] = cause_guest;
          rsp_word[`GCR_XRSP_GPA]   = {
            {GPA_PAD_W{1'b0}}, result[`GCR_XRES_GPAGE], va[OFFSET_W-1:0]
          };
        end else begin
          rsp_word[`GCR_XRSP_PA] =
              physical_address(result[`GCR_XRES_PPN], result[`GCR_XRES_SIZE], va);
        end
      end
      `GCR_ST_PF: begin
        rsp_word[`GCR_XRSP_FAULT] = 1'b1;
        rsp_word[`GCR_XRSP_CAUSE] = cause_page;
      end
      `GCR_ST_GPF: begin
        rsp_word[`GCR_XRSP_FAULT] = 1'b1;
        if (first_checked) begin
          rsp_word[`GCR_XRSP_CAUSE] = cause_page;
        end else begin
          rsp_word[`GCR_XRSP_CAUSE] = cause_guest;
          // a shared walk knows only the page of a final gpa, so its offset is the request's
          rsp_word[`GCR_XRSP_GPA]   = {
            {GPA_PAD_W{1'b0}},
            result[`GCR_XRES_GPAGE],
            result[`GCR_XRES_IMPL] ? result[`GCR_XRES_GOFF] : va[OFFSET_W-1:0]
          };
          rsp_word[`GCR_XRSP_IMPL]  = result[`GCR_XRES_IMPL];
          rsp_word[`GCR_XRSP_IMPLW] = result[`GCR_XRES_IMPL] & result[`GCR_XRES_IMPLW];
        end
      end
      default: begin
        rsp_word[`GCR_XRSP_FAULT] = 1'b1;
        rsp_word[`GCR_XRSP_CAUSE] = first_checked ? cause_page : cause_access;
      end
    endcase
  end

endmodule
