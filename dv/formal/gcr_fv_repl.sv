module gcr_fv_repl_one #(
    parameter L2_WAYS = 8
) (
    input wire [L2_WAYS-1:0] mask,
    input wire [L2_WAYS-1:0] valid,
    input wire [L2_WAYS-1:0] own,
    input wire [L2_WAYS-1:0] plru
);

  localparam WAY_W = $clog2(L2_WAYS);

  wire victim_valid;
  wire [WAY_W-1:0] victim_way;
  // the touch port is not under proof here
  wire [L2_WAYS-1:0] plru_next;

  gcr_repl #(
      .L2_WAYS(L2_WAYS)
  ) u_repl (
      .mask        (mask),
      .valid       (valid),
      .own         (own),
      .plru        (plru),
      .victim_valid(victim_valid),
      .victim_way  (victim_way),
      .touch_valid (1'b0),
      .touch_way   ({WAY_W{1'b0}}),
      .plru_next   (plru_next)
  );

  // own marks valid ways of the filling domain (the bank's way compare)
  wire [L2_WAYS-1:0] own_valid = own & valid;
  wire [L2_WAYS-1:0] allowed = mask & (~valid | own_valid);

  always @(*) begin
    // a victim exactly when some way of the mask is free or the domain's own
    assert (victim_valid == (allowed != {L2_WAYS{1'b0}}));
    // an empty mask never fills
    if (mask == {L2_WAYS{1'b0}}) begin
      assert (!victim_valid);
    end
    // the victim is free or the domain's own, and inside the mask
    if (victim_valid) begin
      assert (mask[victim_way]);
      assert (!valid[victim_way] || own[victim_way]);
      // a free way goes first
      if ((mask & ~valid) != {L2_WAYS{1'b0}}) begin
        assert (!valid[victim_way]);
      end
    end
  end

endmodule

module gcr_fv_repl (
    input wire [3:0] mask4,
    input wire [3:0] valid4,
    input wire [3:0] own4,
    input wire [3:0] plru4,
    input wire [7:0] mask8,
    input wire [7:0] valid8,
    input wire [7:0] own8,
    input wire [7:0] plru8,
    input wire [15:0] mask16,
    input wire [15:0] valid16,
    input wire [15:0] own16,
    input wire [15:0] plru16
);

  // own is only ever raised on valid ways of the filling domain (way_own of the bank)
  always @(*) begin
    assume ((own4 & ~valid4) == 4'd0);
    assume ((own8 & ~valid8) == 8'd0);
    assume ((own16 & ~valid16) == 16'd0);
  end

  gcr_fv_repl_one #(
      .L2_WAYS(4)
  ) u_ways4 (
      .mask (mask4),
      .valid(valid4),
      .own  (own4),
      .plru (plru4)
  );

  gcr_fv_repl_one #(
      .L2_WAYS(8)
  ) u_ways8 (
      .mask (mask8),
      .valid(valid8),
      .own  (own8),
      .plru (plru8)
  );

  gcr_fv_repl_one #(
      .L2_WAYS(16)
  ) u_ways16 (
      .mask (mask16),
      .valid(valid16),
      .own  (own16),
      .plru (plru16)
  );

endmodule
