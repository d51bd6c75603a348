`include "gcr_defs.vh"

module gcr_idx_chk #(
    parameter NDOMAINS = 16
) (
    input wire                              clk,
    input wire                              rst,
    input wire                              s_entropy_valid,
    input wire                              s_entropy_ready,
    input wire [                      63:0] s_entropy_data,
    input wire                              rekey_valid,
    input wire                              rekey_ready,
    input wire [            `GCR_DOM_W-1:0] rekey_domain,
    input wire                              switch_valid,
    input wire                              switch_ready,
    input wire [            `GCR_DOM_W-1:0] switch_domain,
    input wire [              NDOMAINS-1:0] key_valid,
    input wire [NDOMAINS*`GCR_KEYGEN_W-1:0] key_gen
);

  localparam GEN_W = `GCR_KEYGEN_W;
  localparam WORDS_PER_KEY = 3;
  localparam COUNT_W = 16;

  wire entropy_fire = s_entropy_valid && s_entropy_ready;
  wire switch_fire = switch_valid && switch_ready;
  logic [COUNT_W-1:0] words_drawn;

  // entropy words accepted since reset
  always_ff @(posedge clk) begin
    if (rst) begin
      words_drawn <= '0;
    end else if (entropy_fire && words_drawn != '1) begin
      words_drawn <= words_drawn + 1'b1;
    end
  end

  // nothing is accepted or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !s_entropy_ready && !rekey_ready && !switch_valid);

  // words are asked for until every key is drawn
  a_draw_ready :
  assert property (@(posedge clk) disable iff (rst) !(&key_valid) |-> s_entropy_ready);

  a_rekey_after_draw :
  assert property (@(posedge clk) disable iff (rst) rekey_ready |-> &key_valid);

  // handshakes
  a_entropy_hold :
  assert property (@(posedge clk) disable iff (rst)
    s_entropy_valid && !s_entropy_ready |=> s_entropy_valid && $stable(
      s_entropy_data
  ));

  a_rekey_hold :
  assert property (@(posedge clk) disable iff (rst)
    rekey_valid && !rekey_ready |=> rekey_valid && $stable(
      rekey_domain
  ));

  a_rekey_domain :
  assert property (@(posedge clk) disable iff (rst) rekey_valid |-> int'(rekey_domain) < NDOMAINS);

  a_switch_hold :
  assert property (@(posedge clk) disable iff (rst)
    switch_valid && !switch_ready |=> switch_valid && $stable(
      switch_domain
  ));

  // the generation is read from the port slice, because a generate-local net inside $past can
  // resolve to another iteration's copy in the top-level model
  for (genvar domain = 0; domain < NDOMAINS; domain++) begin : g_domain
    // keys arrive in domain order, three words each
    a_key_order :
    assert property (@(posedge clk) disable iff (rst) $past(
        !rst
    ) && key_valid[domain] && !$past(
        key_valid[domain]
    ) |-> $past(
        entropy_fire
    ) && $past(
        words_drawn
    ) == WORDS_PER_KEY * domain + WORDS_PER_KEY - 1);

    a_key_kept :
    assert property (@(posedge clk) disable iff (rst) $past(
        !rst
    ) && $past(
        key_valid[domain]
    ) |-> key_valid[domain]);

    // the generation moves only on a switch, by one
    a_gen_switch :
    assert property (@(posedge clk) disable iff (rst) $past(
        !rst
    ) && key_gen[domain*GEN_W+:GEN_W] != $past(
        key_gen[domain*GEN_W+:GEN_W]
    ) |-> $past(
        switch_fire
    ) && $past(
        switch_domain
    ) == domain);

    a_gen_step :
    assert property (@(posedge clk) disable iff (rst)
      switch_fire && switch_domain == domain |=> key_gen[domain*GEN_W+:GEN_W] == $past(
        key_gen[domain*GEN_W+:GEN_W]
    ) + 1'b1);
  end

endmodule

bind gcr_idx gcr_idx_chk #(
    .NDOMAINS(NDOMAINS)
) u_gcr_idx_chk (
    .clk            (clk),
    .rst            (rst),
    .s_entropy_valid(s_entropy_valid),
    .s_entropy_ready(s_entropy_ready),
    .s_entropy_data (s_entropy_data),
    .rekey_valid    (rekey_valid),
    .rekey_ready    (rekey_ready),
    .rekey_domain   (rekey_domain),
    .switch_valid   (switch_valid),
    .switch_ready   (switch_ready),
    .switch_domain  (switch_domain),
    .key_valid      (key_valid),
    .key_gen        (key_gen)
);
