`include "gcr_defs.vh"

module gcr_idx_fn #(
    parameter SET_W = 6
) (
    input  wire [    `GCR_VPN_W-1:0] vpn,
    input  wire [   `GCR_VMID_W-1:0] vmid,
    input  wire [    `GCR_KEY_W-1:0] key,
    input  wire [  `GCR_KEY_W/3-1:0] late_permute,
    output wire [   `GCR_BANK_W-1:0] bank,
    output wire [`GCR_SET_W_MAX-1:0] set
);

  localparam STATE_W = 64;
  localparam NIBBLES = STATE_W / 4;
  localparam ROUNDS = 2;
  localparam STAGES = 6;
  localparam PAIRS = STATE_W / 2;
  localparam FOLD_W = `GCR_FOLD_W;
  localparam USED_W = `GCR_BANK_W + SET_W;

  // nibble substitution table
  function [3:0] sbox;
    input [3:0] value;
    begin
      case (value)
        4'h0: sbox = 4'hc;
        4'h1: sbox = 4'h5;
        4'h2: sbox = 4'h6;
        4'h3: sbox = 4'hb;
        4'h4: sbox = 4'h9;
        4'h5: sbox = 4'h0;
        4'h6: sbox = 4'ha;
        4'h7: sbox = 4'hd;
        4'h8: sbox = 4'h3;
        4'h9: sbox = 4'he;
        4'ha: sbox = 4'hf;
        4'hb: sbox = 4'h8;
        4'hc: sbox = 4'h4;
        4'hd: sbox = 4'h7;
        4'he: sbox = 4'h1;
        default: sbox = 4'h2;
      endcase
    end
  endfunction

  // state bits that fold into one output bit
  function [STATE_W-1:0] fold_mask;
    input integer position;
    integer j;
    begin
      fold_mask = {STATE_W{1'b0}};
      for (j = position; j < STATE_W; j = j + FOLD_W) begin
        fold_mask[j] = 1'b1;
      end
    end
  endfunction

  // the second round reads an equal copy of the permute key
  wire [ROUNDS*STATE_W-1:0] permute_key = {late_permute, key[2*STATE_W+:STATE_W]};
  wire [(ROUNDS+1)*STATE_W-1:0] round_state;
  wire [STATE_W-1:0] result;
  wire [USED_W-1:0] fold;

  assign round_state[STATE_W-1:0] = {{(STATE_W - `GCR_VMID_W - `GCR_VPN_W) {1'b0}}, vmid, vpn};

  genvar round;
  genvar nibble;
  genvar stage;
  genvar pair;
  genvar out_bit;

  generate
    for (round = 0; round < ROUNDS; round = round + 1) begin : g_round
      wire [STATE_W-1:0] whitened = round_state[round*STATE_W+:STATE_W] ^ key[round*STATE_W+:STATE_W];
      wire [(STAGES+1)*STATE_W-1:0] stage_state;

      // substitution
      for (nibble = 0; nibble < NIBBLES; nibble = nibble + 1) begin : g_sbox
        assign stage_state[4*nibble+:4] = sbox(whitened[4*nibble+:4]);
      end

      // butterfly stages, pair p of stage g joins bits j and j + 2^g
      for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
        localparam STRIDE = 1 << stage;
        wire [STATE_W-1:0] stage_in = stage_state[stage*STATE_W+:STATE_W];

        for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
          localparam LOW = ((pair >> stage) << (stage + 1)) | (pair & (STRIDE - 1));
          localparam HIGH = LOW + STRIDE;
          localparam CONTROL = (11 * (STAGES * round + stage) + pair) % STATE_W;
          wire swap = permute_key[round*STATE_W+CONTROL];

          assign stage_state[(stage+1)*STATE_W+LOW]  = swap ? stage_in[HIGH] : stage_in[LOW];
          assign stage_state[(stage+1)*STATE_W+HIGH] = swap ? stage_in[LOW] : stage_in[HIGH];
        end
      end

      assign round_state[(round+1)*STATE_W+:STATE_W] = stage_state[STAGES*STATE_W+:STATE_W];
    end
  endgenerate

  assign result = round_state[ROUNDS*STATE_W+:STATE_W];

  // xor fold to bank and set
  generate
    for (out_bit = 0; out_bit < USED_W; out_bit = out_bit + 1) begin : g_fold
      localparam [STATE_W-1:0] MASK = fold_mask(out_bit);
      assign fold[out_bit] = ^(result & MASK);
    end
  endgenerate

  assign bank = fold[`GCR_BANK_W-1:0];

  generate
    if (SET_W < `GCR_SET_W_MAX) begin : g_narrow
      assign set = {{(`GCR_SET_W_MAX - SET_W) {1'b0}}, fold[`GCR_BANK_W+:SET_W]};
    end else begin : g_full
      assign set = fold[`GCR_BANK_W+:SET_W];
    end
  endgenerate

endmodule
