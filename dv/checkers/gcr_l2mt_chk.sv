`include "gcr_defs.vh"

module gcr_l2mt_chk #(
    parameter int NCORES = 8
) (
    input logic clk,
    input logic rst,

    input logic                                       miss_valid,
    input logic [               `GCR_CTX_GMXR:0] miss_key,
    input logic [                     `GCR_SRC_W-1:0] miss_src,
    input logic                                       miss_joined,
    input logic                                       miss_allocated,
    input logic                                       miss_retry,
    input logic                                       free_valid,
    input logic [                  `GCR_MENTRY_W-1:0] free_entry,
    input logic [              `GCR_MISS_ENTRIES-1:0] entry_queued,
    input logic [              `GCR_MISS_ENTRIES-1:0] entry_walking,
    input logic [   `GCR_MISS_ENTRIES*`GCR_CTX_W-1:0] entry_ctx,
    input logic [     `GCR_MISS_ENTRIES*4*NCORES-1:0] entry_waiters
);

  localparam int ENTRIES = `GCR_MISS_ENTRIES;
  localparam int CTX_W = `GCR_CTX_W;
  localparam int WAITERS = 4 * NCORES;

  // page, kind, ASID, VMID, domain and G-stage MXR sit at the bottom of the context
  localparam int KEY_W = `GCR_CTX_GMXR + 1;

  function automatic bit same_walk(logic [KEY_W-1:0] a, logic [KEY_W-1:0] b);
    return a == b;
  endfunction

  // arguments carry the sampled values into the functions
  function automatic bit walk_twice(logic [ENTRIES-1:0] live, logic [ENTRIES*CTX_W-1:0] ctx);
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (live[i] && live[j] && same_walk(ctx[i*CTX_W+:KEY_W], ctx[j*CTX_W+:KEY_W])) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit waiter_twice(logic [ENTRIES-1:0] live,
                                      logic [ENTRIES*WAITERS-1:0] waiters);
    logic [WAITERS-1:0] seen;
    seen = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (live[e]) begin
        if ((seen & waiters[e*WAITERS+:WAITERS]) != '0) return 1'b1;
        seen = seen | waiters[e*WAITERS+:WAITERS];
      end
    end
    return 1'b0;
  endfunction

  function automatic bit joined_elsewhere(logic [ENTRIES-1:0] live,
                                          logic [ENTRIES*CTX_W-1:0] ctx,
                                          logic [ENTRIES*WAITERS-1:0] waiters,
                                          logic [`GCR_SRC_W-1:0] src, logic [KEY_W-1:0] asked);
    for (int e = 0; e < ENTRIES; e++) begin
      if (live[e] && waiters[e*WAITERS+int'(src)] && !same_walk(ctx[e*CTX_W+:KEY_W], asked)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  wire [ENTRIES-1:0] busy = entry_queued | entry_walking;
  wire [WAITERS-1:0] src_hot = {{(WAITERS - 1) {1'b0}}, 1'b1} << miss_src;

  // waiter vectors as they stand at the free, for the answered sources
  logic [WAITERS-1:0] waiting_reg;
  logic [WAITERS-1:0] answered;

  always_comb begin
    answered = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (free_valid && free_entry == e[`GCR_MENTRY_W-1:0]) answered = entry_waiters[e*WAITERS+:WAITERS];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting_reg <= '0;
    end else begin
      waiting_reg <= (waiting_reg & ~answered) | ((miss_joined || miss_allocated) ? src_hot : '0);
    end
  end

  // a miss joins, allocates or is retried, exactly one of them
  assert property (@(posedge clk) disable iff (rst)
    int'(miss_joined) + int'(miss_allocated) + int'(miss_retry) == int'(miss_valid))
  else $error("l2mt: miss neither joined, allocated nor retried exactly once");

  // a miss and a fill never meet in s3, and an MSHR has one miss at a time
  assert property (@(posedge clk) disable iff (rst) !(miss_valid && free_valid))
  else $error("l2mt: miss and free in one cycle");

  assert property (@(posedge clk) disable iff (rst) miss_valid |-> (waiting_reg & src_hot) == '0)
  else $error("l2mt: second miss of a waiting source");

  // at most one walk per page and context
  assert property (@(posedge clk) disable iff (rst) !walk_twice(busy, entry_ctx))
  else $error("l2mt: two live entries for one walk");

  // every waiting source is in exactly one live entry, which walks its context, and the
  // fill of that entry answers it once
  assert property (@(posedge clk) disable iff (rst) !waiter_twice(busy, entry_waiters))
  else $error("l2mt: source waiting in two live entries");

  assert property (@(posedge clk) disable iff (rst)
    (miss_joined || miss_allocated) |=>
      !joined_elsewhere(busy, entry_ctx, entry_waiters, $past(miss_src), $past(miss_key)))
  else $error("l2mt: miss joined an entry of another walk");

  assert property (@(posedge clk) disable iff (rst) (answered & ~waiting_reg) == '0)
  else $error("l2mt: source answered that was not waiting");

  assert property (@(posedge clk) disable iff (rst) free_valid |-> |(busy & (1 << free_entry)))
  else $error("l2mt: free of an entry that is not live");

endmodule

bind gcr_l2mt gcr_l2mt_chk #(
    .NCORES(NCORES)
) u_gcr_l2mt_chk (
    .clk           (clk),
    .rst           (rst),
    .miss_valid    (miss_valid),
    .miss_key      (miss_ctx[`GCR_CTX_GMXR:0]),
    .miss_src      (miss_src),
    .miss_joined   (miss_joined),
    .miss_allocated(miss_allocated),
    .miss_retry    (miss_retry),
    .free_valid    (free_valid),
    .free_entry    (free_entry),
    .entry_queued  (entry_queued),
    .entry_walking (entry_walking),
    .entry_ctx     (entry_ctx),
    .entry_waiters (entry_waiters)
);
