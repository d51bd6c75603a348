`include "gcr_defs.vh"

module gcr_csr_fq #(
    parameter NL1 = 16
) (
    input wire clk,
    input wire rst,

    // walk faults from the l1 tlbs
    input wire [            NL1-1:0] fault_valid,
    input wire [NL1*`GCR_FREC_W-1:0] fault_rec,

    // register side
    input  wire                   pop,
    output wire [`GCR_FREC_W-1:0] head,
    output wire [            4:0] count,
    output wire [           15:0] overflow
);

  localparam REC_W = `GCR_FREC_W;
  localparam DEPTH = 16;
  localparam PTR_W = 4;
  localparam COUNT_W = 5;
  localparam OVF_W = 16;
  localparam DROP_W = $clog2(NL1 + 2);
  localparam [COUNT_W-1:0] FULL = DEPTH;

  // holding register per l1
  reg [NL1-1:0] slot_valid_reg;
  reg [NL1*REC_W-1:0] slot_rec_reg;
  reg [NL1-1:0] rr_mask_reg;
  wire [NL1-1:0] grant;
  wire [NL1-1:0] grant_above;

  gcr_rr #(
      .N(NL1)
  ) u_rr (
      .req        (slot_valid_reg),
      .mask       (rr_mask_reg),
      .grant      (grant),
      .grant_above(grant_above)
  );

  wire move = |slot_valid_reg;
  wire [NL1-1:0] slot_free = ~slot_valid_reg | grant;
  wire [NL1-1:0] slot_drop = fault_valid & ~slot_free;
  wire [NL1-1:0] slot_load = fault_valid & slot_free;

  // granted record, and-or select
  reg [REC_W-1:0] move_rec;
  integer l;
  always @* begin
    move_rec = {REC_W{1'b0}};
    for (l = 0; l < NL1; l = l + 1) begin
      move_rec = move_rec | ({REC_W{grant[l]}} & slot_rec_reg[l*REC_W+:REC_W]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= {NL1{1'b0}};
      rr_mask_reg <= {NL1{1'b0}};
    end else begin
      slot_valid_reg <= (slot_valid_reg & ~grant) | slot_load;
      if (move) begin
        rr_mask_reg <= grant_above;
      end
    end
  end

  genvar s;
  generate
    for (s = 0; s < NL1; s = s + 1) begin : g_slot
      always @(posedge clk) begin
        if (slot_load[s]) begin
          slot_rec_reg[s*REC_W+:REC_W] <= fault_rec[s*REC_W+:REC_W];
        end
      end
    end
  endgenerate

  // queue
  reg [REC_W-1:0] queue_reg[0:DEPTH-1];
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [COUNT_W-1:0] count_reg;

  wire empty = count_reg == {COUNT_W{1'b0}};
  wire full = count_reg == FULL;
  wire pop_fire = pop & ~empty;
  wire push = move & (~full | pop);
  wire queue_drop = move & full & ~pop;

  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop_fire) begin
        head_reg <= head_reg + 1'b1;
      end
      if (push && !pop_fire) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop_fire && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      queue_reg[tail_reg] <= move_rec;
    end
  end

  assign head  = empty ? {REC_W{1'b0}} : queue_reg[head_reg];
  assign count = count_reg;

  // dropped records, counted a cycle later
  wire [DROP_W-1:0] slot_drops;
  reg  [DROP_W-1:0] drops_reg;
  reg  [ OVF_W-1:0] overflow_reg;

  gcr_csr_popcount #(
      .N(NL1),
      .W(DROP_W)
  ) u_drops (
      .bits (slot_drop),
      .count(slot_drops)
  );

  wire [OVF_W:0] overflow_sum = {1'b0, overflow_reg} + {{(OVF_W + 1 - DROP_W) {1'b0}}, drops_reg};

  always @(posedge clk) begin
    if (rst) begin
      drops_reg <= {DROP_W{1'b0}};
      overflow_reg <= {OVF_W{1'b0}};
    end else begin
      drops_reg <= slot_drops + {{(DROP_W - 1) {1'b0}}, queue_drop};
      overflow_reg <= overflow_sum[OVF_W] ? {OVF_W{1'b1}} : overflow_sum[OVF_W-1:0];
    end
  end

  assign overflow = overflow_reg;

endmodule
