`include "gcr_defs.vh"

module gcr_l1perm (
    input  wire [   `GCR_ACC_W-1:0] access,
    input  wire [  `GCR_PRIV_W-1:0] priv,
    input  wire                     sum,
    input  wire                     mxr,
    input  wire                     gmxr,
    input  wire                     check_first,
    input  wire                     check_gstage,
    // the global bit takes no part in the check
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`GCR_S1PERM_W-1:0] s1perm,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `GCR_GPERM_W-1:0] gperm,
    output wire                     first_fault,
    output wire                     gstage_fault,
    output wire                     first_ad,
    output wire                     gstage_ad,
    output reg  [ `GCR_CAUSE_W-1:0] cause_access,
    output reg  [ `GCR_CAUSE_W-1:0] cause_page,
    output reg  [ `GCR_CAUSE_W-1:0] cause_guest
);

  wire is_fetch;
  wire is_store;
  wire is_hlvx;
  wire is_load;

  assign is_fetch = access == `GCR_ACC_FETCH;
  assign is_store = access == `GCR_ACC_STORE;
  assign is_hlvx  = access == `GCR_ACC_HLVX;
  assign is_load  = access == `GCR_ACC_LOAD;

  // first stage, at the request's own (possibly virtual) privilege
  wire first_read;
  wire first_user_ok;
  wire first_rwx_ok;

  assign first_read = s1perm[`GCR_S1_R] | (mxr & s1perm[`GCR_S1_X]);

  assign first_rwx_ok = (is_fetch & s1perm[`GCR_S1_X])
                      | (is_load & first_read)
                      | (is_hlvx & s1perm[`GCR_S1_X])
                      | (is_store & s1perm[`GCR_S1_W] & s1perm[`GCR_S1_D]);

  assign first_user_ok = (priv == `GCR_PRIV_U) ? s1perm[`GCR_S1_U]
                                               : (~s1perm[`GCR_S1_U] | (sum & ~is_fetch));

  assign first_fault = check_first & ~(first_rwx_ok & first_user_ok & s1perm[`GCR_S1_A]);

  // passes but for a or d, which a hardware update can set
  wire first_rwx_nod;

  assign first_rwx_nod = (is_fetch & s1perm[`GCR_S1_X])
                       | (is_load & first_read)
                       | (is_hlvx & s1perm[`GCR_S1_X])
                       | (is_store & s1perm[`GCR_S1_W]);

  assign first_ad = check_first & first_rwx_nod & first_user_ok
                  & (~s1perm[`GCR_S1_A] | (is_store & ~s1perm[`GCR_S1_D]));

  // g stage, every access checked as a user access
  wire gstage_read;
  wire gstage_rwx_ok;

  assign gstage_read = gperm[`GCR_GS_R] | (gmxr & gperm[`GCR_GS_X]);

  assign gstage_rwx_ok = (is_fetch & gperm[`GCR_GS_X])
                       | (is_load & gstage_read)
                       | (is_hlvx & gperm[`GCR_GS_X])
                       | (is_store & gperm[`GCR_GS_W] & gperm[`GCR_GS_D]);

  assign gstage_fault = check_gstage & ~(gstage_rwx_ok & gperm[`GCR_GS_U] & gperm[`GCR_GS_A]);

  wire gstage_rwx_nod;

  assign gstage_rwx_nod = (is_fetch & gperm[`GCR_GS_X])
                        | (is_load & gstage_read)
                        | (is_hlvx & gperm[`GCR_GS_X])
                        | (is_store & gperm[`GCR_GS_W]);

  assign gstage_ad = check_gstage & gstage_rwx_nod & gperm[`GCR_GS_U]
                   & (~gperm[`GCR_GS_A] | (is_store & ~gperm[`GCR_GS_D]));

  // exception codes by access type
  always @(*) begin
    case (access)
      `GCR_ACC_FETCH: begin
        cause_access = `GCR_CAUSE_FETCH_AF;
        cause_page   = `GCR_CAUSE_FETCH_PF;
        cause_guest  = `GCR_CAUSE_FETCH_GPF;
      end
      `GCR_ACC_STORE: begin
        cause_access = `GCR_CAUSE_STORE_AF;
        cause_page   = `GCR_CAUSE_STORE_PF;
        cause_guest  = `GCR_CAUSE_STORE_GPF;
      end
      default: begin
        cause_access = `GCR_CAUSE_LOAD_AF;
        cause_page   = `GCR_CAUSE_LOAD_PF;
        cause_guest  = `GCR_CAUSE_LOAD_GPF;
      end
    endcase
  end

endmodule
