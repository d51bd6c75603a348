`include "gcr_defs.vh"

// index lanes with the capture registers of the L1 MSHRs behind them, so that the lane
// is timed from the core port to a register under the block's own constraints
module gcr_idx_lane #(
    parameter NCORES   = 8,
    parameter NDOMAINS = 16,
    parameter SET_W    = 6
) (
    input wire clk,
    input wire rst,

    input  wire [     NCORES*`GCR_VA_W-1:0] lane_va,
    input  wire [               NCORES-1:0] lane_virt,
    input  wire [   NCORES*`GCR_VMID_W-1:0] lane_vmid,
    input  wire [    NCORES*`GCR_DOM_W-1:0] lane_domain,
    input  wire [               NCORES-1:0] lane_capture,
    output wire [   NCORES*`GCR_BANK_W-1:0] captured_bank,
    output wire [NCORES*`GCR_SET_W_MAX-1:0] captured_set,
    output wire [ NCORES*`GCR_KEYGEN_W-1:0] captured_keygen,

    input  wire        s_entropy_valid,
    output wire        s_entropy_ready,
    input  wire [63:0] s_entropy_data
);

  localparam BANK_W = `GCR_BANK_W;
  localparam SETS_W = `GCR_SET_W_MAX;
  localparam GEN_W = `GCR_KEYGEN_W;

  wire [ NCORES*BANK_W-1:0] lane_bank;
  wire [ NCORES*SETS_W-1:0] lane_set;
  wire [  NCORES*GEN_W-1:0] lane_keygen;
  // outputs the lanes do not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   `GCR_BANK_W-1:0] fence_bank;
  wire [`GCR_SET_W_MAX-1:0] fence_set;
  wire                      rekey_ready;
  wire                      switch_valid;
  wire [    `GCR_DOM_W-1:0] switch_domain;
  wire [      NDOMAINS-1:0] key_valid;
  wire [NDOMAINS*GEN_W-1:0] key_gen;
  /* verilator lint_on UNUSEDSIGNAL */

  gcr_idx #(
      .NCORES  (NCORES),
      .NDOMAINS(NDOMAINS),
      .SET_W   (SET_W)
  ) u_idx (
      .clk            (clk),
      .rst            (rst),
      .lane_va        (lane_va),
      .lane_virt      (lane_virt),
      .lane_vmid      (lane_vmid),
      .lane_domain    (lane_domain),
      .lane_bank      (lane_bank),
      .lane_set       (lane_set),
      .lane_keygen    (lane_keygen),
      .fence_vpn      ({`GCR_VPN_W{1'b0}}),
      .fence_virt     (1'b0),
      .fence_vmid     ({`GCR_VMID_W{1'b0}}),
      .fence_domain   ({`GCR_DOM_W{1'b0}}),
      .fence_bank     (fence_bank),
      .fence_set      (fence_set),
      .s_entropy_valid(s_entropy_valid),
      .s_entropy_ready(s_entropy_ready),
      .s_entropy_data (s_entropy_data),
      .rekey_valid    (1'b0),
      .rekey_ready    (rekey_ready),
      .rekey_domain   ({`GCR_DOM_W{1'b0}}),
      .switch_valid   (switch_valid),
      .switch_ready   (1'b1),
      .switch_domain  (switch_domain),
      .key_valid      (key_valid),
      .key_gen        (key_gen)
  );

  // capture registers
  reg [NCORES*BANK_W-1:0] bank_reg;
  reg [NCORES*SETS_W-1:0] set_reg;
  reg [ NCORES*GEN_W-1:0] keygen_reg;

  genvar core;
  generate
    for (core = 0; core < NCORES; core = core + 1) begin : g_capture
      always @(posedge clk) begin
        if (lane_capture[core]) begin
          bank_reg[core*BANK_W+:BANK_W] <= lane_bank[core*BANK_W+:BANK_W];
          set_reg[core*SETS_W+:SETS_W]  <= lane_set[core*SETS_W+:SETS_W];
          keygen_reg[core*GEN_W+:GEN_W] <= lane_keygen[core*GEN_W+:GEN_W];
        end
      end
    end
  endgenerate

  assign captured_bank   = bank_reg;
  assign captured_set    = set_reg;
  assign captured_keygen = keygen_reg;

endmodule
