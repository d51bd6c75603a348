`include "gcr_defs.vh"

module gcr_repl #(
    parameter L2_WAYS = 8
) (
    // victim choice for a fill
    input  wire [        L2_WAYS-1:0] mask,
    input  wire [        L2_WAYS-1:0] valid,
    input  wire [        L2_WAYS-1:0] own,
    input  wire [        L2_WAYS-1:0] plru,
    output wire                       victim_valid,
    output wire [$clog2(L2_WAYS)-1:0] victim_way,

    // plru state after an access by the domain owning mask
    input  wire                       touch_valid,
    input  wire [$clog2(L2_WAYS)-1:0] touch_way,
    output wire [        L2_WAYS-1:0] plru_next
);

  localparam WAY_W = $clog2(L2_WAYS);

  // the tree over the k ways of a mask works on their ranks 0..k-1 in way order.
  // a node over n ranks from lo keeps ranks lo..lo+ceil(n/2)-1 on its left, and its
  // bit sits in the plru slot of the mask way holding the last left rank, set when
  // the victim lies right of the split

  // ranks under node j of the k-leaf tree
  function [L2_WAYS-1:0] node_range;
    input integer leaves;
    input integer node;
    integer lo;
    integer hi;
    integer split;
    integer step;
    integer r;
    begin
      lo = 0;
      hi = leaves - 1;
      node_range = {L2_WAYS{1'b0}};
      for (step = 0; step < L2_WAYS; step = step + 1) begin
        if (lo < hi) begin
          split = lo + (hi - lo + 2) / 2 - 1;
          if (split == node) begin
            for (r = 0; r < L2_WAYS; r = r + 1) begin
              node_range[r] = (r >= lo && r <= hi);
            end
            lo = hi;
          end else if (node < split) begin
            hi = split;
          end else begin
            lo = split + 1;
          end
        end
      end
    end
  endfunction

  function [L2_WAYS-1:0] ranks_upto;
    input integer last;
    integer r;
    begin
      ranks_upto = {L2_WAYS{1'b0}};
      for (r = 0; r < L2_WAYS; r = r + 1) begin
        ranks_upto[r] = (r <= last);
      end
    end
  endfunction

  // nodes on the path from the root to leaf i, where the leaf lies left (right) of the split
  function [L2_WAYS-1:0] path_nodes;
    input integer leaves;
    input integer leaf;
    input integer right_side;
    integer node;
    reg [L2_WAYS-1:0] range_bits;
    begin
      path_nodes = {L2_WAYS{1'b0}};
      for (node = 0; node < leaves - 1; node = node + 1) begin
        range_bits = node_range(leaves, node);
        if (range_bits[leaf] && ((leaf > node) == (right_side != 0))) begin
          path_nodes[node] = 1'b1;
        end
      end
    end
  endfunction

  // mask ways below each way, one-hot, by a chain of shifts (one mux level per way)
  reg [(L2_WAYS+1)*(L2_WAYS+1)-1:0] below_hot;
  integer cw;

  always @* begin
    below_hot = {((L2_WAYS + 1) * (L2_WAYS + 1)) {1'b0}};
    below_hot[0] = 1'b1;
    for (cw = 0; cw < L2_WAYS; cw = cw + 1) begin
      below_hot[(cw+1)*(L2_WAYS+1)+:(L2_WAYS+1)] = mask[cw] ?
          {below_hot[cw*(L2_WAYS+1)+:L2_WAYS], 1'b0} : below_hot[cw*(L2_WAYS+1)+:(L2_WAYS+1)];
    end
  end

  // way to rank, and the number of mask ways, one-hot
  wire [L2_WAYS*L2_WAYS-1:0] rank_hot;
  // an empty mask needs no tree, so count zero is left out
  wire [L2_WAYS:1] count_hot = below_hot[L2_WAYS*(L2_WAYS+1)+1+:L2_WAYS];

  genvar hw;
  generate
    for (hw = 0; hw < L2_WAYS; hw = hw + 1) begin : g_rank
      assign rank_hot[hw*L2_WAYS+:L2_WAYS] = {L2_WAYS{mask[hw]}} &
          below_hot[hw*(L2_WAYS+1)+:L2_WAYS];
    end
  endgenerate

  // node bits and own ways packed into rank order
  reg [L2_WAYS-1:0] node_bits;
  reg [L2_WAYS-1:0] own_ranks;
  reg [L2_WAYS-1:0] touch_ranks;
  integer pw;
  integer pr;

  always @* begin
    node_bits   = {L2_WAYS{1'b0}};
    own_ranks   = {L2_WAYS{1'b0}};
    touch_ranks = {L2_WAYS{1'b0}};
    for (pr = 0; pr < L2_WAYS; pr = pr + 1) begin
      for (pw = 0; pw < L2_WAYS; pw = pw + 1) begin
        node_bits[pr] = node_bits[pr] | (rank_hot[pw*L2_WAYS+pr] & plru[pw]);
        own_ranks[pr] = own_ranks[pr] | (rank_hot[pw*L2_WAYS+pr] & own[pw]);
        touch_ranks[pr] = touch_ranks[pr] | (rank_hot[pw*L2_WAYS+pr] & (touch_way == pw[WAY_W-1:0]));
      end
    end
  end

  // tree walk and touch update for every tree size, kept by the mask count
  wire [L2_WAYS*L2_WAYS-1:0] leaf_taken;
  wire [L2_WAYS*L2_WAYS-1:0] node_touched;

  genvar tk;
  genvar tj;
  genvar ti;
  generate
    for (tk = 1; tk <= L2_WAYS; tk = tk + 1) begin : g_tree
      wire [L2_WAYS-1:0] go_right;

      for (tj = 0; tj < L2_WAYS; tj = tj + 1) begin : g_node
        if (tj < tk - 1) begin : g_used
          localparam [L2_WAYS-1:0] RANGE = node_range(tk, tj);
          localparam [L2_WAYS-1:0] LEFT = RANGE & ranks_upto(tj);
          localparam [L2_WAYS-1:0] RIGHT = RANGE & ~ranks_upto(tj);

          // a side without an own way is never chosen
          assign go_right[tj] = (node_bits[tj] && |(own_ranks & RIGHT)) || !(|(own_ranks & LEFT));
          assign node_touched[(tk-1)*L2_WAYS+tj] = count_hot[tk] && |(touch_ranks & RANGE);
        end else begin : g_unused
          assign go_right[tj] = 1'b0;
          assign node_touched[(tk-1)*L2_WAYS+tj] = 1'b0;
        end
      end

      for (ti = 0; ti < L2_WAYS; ti = ti + 1) begin : g_leaf
        if (ti < tk) begin : g_used
          localparam [L2_WAYS-1:0] GO_LEFT = path_nodes(tk, ti, 0);
          localparam [L2_WAYS-1:0] GO_RIGHT = path_nodes(tk, ti, 1);

          assign leaf_taken[(tk-1)*L2_WAYS+ti] = count_hot[tk] &&
              !(|(GO_LEFT & go_right)) && !(|(GO_RIGHT & ~go_right));
        end else begin : g_unused
          assign leaf_taken[(tk-1)*L2_WAYS+ti] = 1'b0;
        end
      end
    end
  endgenerate

  reg [L2_WAYS-1:0] plru_ranks;
  reg [L2_WAYS-1:0] update_ranks;
  integer sk;

  always @* begin
    plru_ranks   = {L2_WAYS{1'b0}};
    update_ranks = {L2_WAYS{1'b0}};
    for (sk = 0; sk < L2_WAYS; sk = sk + 1) begin
      plru_ranks   = plru_ranks | leaf_taken[sk*L2_WAYS+:L2_WAYS];
      update_ranks = update_ranks | node_touched[sk*L2_WAYS+:L2_WAYS];
    end
  end

  // back from ranks to ways
  reg [L2_WAYS-1:0] plru_hot;
  reg [L2_WAYS-1:0] update_hot;
  reg [L2_WAYS-1:0] toward_hot;
  integer bw;
  integer br;

  always @* begin
    plru_hot   = {L2_WAYS{1'b0}};
    update_hot = {L2_WAYS{1'b0}};
    toward_hot = {L2_WAYS{1'b0}};
    for (bw = 0; bw < L2_WAYS; bw = bw + 1) begin
      for (br = 0; br < L2_WAYS; br = br + 1) begin
        plru_hot[bw] = plru_hot[bw] | (rank_hot[bw*L2_WAYS+br] & plru_ranks[br]);
        update_hot[bw] = update_hot[bw] | (rank_hot[bw*L2_WAYS+br] & update_ranks[br]);
        // a touched leaf at or left of the split points the node right
        toward_hot[bw] = toward_hot[bw] |
            (rank_hot[bw*L2_WAYS+br] & |(touch_ranks & ranks_upto(br)));
      end
    end
  end

  // lowest invalid candidate
  wire [L2_WAYS-1:0] invalid_ways = mask & ~valid;
  wire [L2_WAYS-1:0] candidates = mask & (~valid | own);
  wire [L2_WAYS-1:0] lowest_invalid = invalid_ways & ~(invalid_ways - {{(L2_WAYS - 1) {1'b0}}, 1'b1});
  wire [L2_WAYS-1:0] victim_hot = (|invalid_ways) ? lowest_invalid : plru_hot;

  reg [WAY_W-1:0] victim_index;
  integer vw;

  always @* begin
    victim_index = {WAY_W{1'b0}};
    for (vw = 0; vw < L2_WAYS; vw = vw + 1) begin
      victim_index = victim_index | ({WAY_W{victim_hot[vw]}} & vw[WAY_W-1:0]);
    end
  end

  assign victim_valid = |candidates;
  assign victim_way = victim_index;
  assign plru_next = (touch_valid ? update_hot : {L2_WAYS{1'b0}}) & toward_hot |
      ~(touch_valid ? update_hot : {L2_WAYS{1'b0}}) & plru;

endmodule
