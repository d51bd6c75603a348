`include "gcr_defs.vh"

module gcr_l1ret_chk
  import gcr_fence_rule_pkg::*;
#(
    parameter SLOTS = 16
) (
    input logic clk,
    input logic rst,

    input logic                   hit_load,
    input logic [`GCR_XRSP_W-1:0] hit_word,
    input logic [`GCR_HCTX_W-1:0] hit_context,
    input logic                   push,
    input logic [`GCR_XRSP_W-1:0] push_word,
    input logic [`GCR_HCTX_W-1:0] push_context,

    input logic [             `GCR_MSHRS-1:0] release_due,
    input logic [             `GCR_MSHRS-1:0] release_late,
    input logic [ `GCR_MSHRS*`GCR_XRSP_W-1:0] release_word,
    input logic [`GCR_MSHRS*`GCR_HCTX_W-1:0] release_context,
    input logic [             `GCR_MSHRS-1:0] release_show,
    input logic [             `GCR_MSHRS-1:0] release_take,

    input logic                   m_rsp_valid,
    input logic                   m_rsp_ready,
    input logic                   m_rsp_offered,
    input logic [`GCR_XRSP_W-1:0] m_rsp,
    input logic                   hit_valid,
    input logic                   hit_drain,
    input logic [            1:0] held_count,
    input logic [            1:0] out_source,

    input logic                    flush_fence_valid,
    input logic [`GCR_FENCE_W-1:0] flush_fence,
    input logic [       SLOTS-1:0] flush_slot,
    input logic [       SLOTS-1:0] fence_drain
);

  localparam int XRSP_W = `GCR_XRSP_W;
  localparam int PLACES = 3;

  localparam logic [1:0] OUT_HIT = 2'd0;
  localparam logic [1:0] OUT_HELD = 2'd1;
  localparam logic [1:0] OUT_RELEASE0 = 2'd2;
  localparam logic [1:0] OUT_RELEASE1 = 2'd3;

  wire take = m_rsp_valid && m_rsp_ready;
  wire is_release = out_source == OUT_RELEASE0 || out_source == OUT_RELEASE1;
  wire buffer_pop = take && out_source == OUT_HELD;
  wire hit_pop = take && out_source == OUT_HIT;

  // shadow return buffer in push order, hit slot, and the offer kept
  logic [XRSP_W-1:0] buffer_reg[PLACES];
  int length_reg;
  logic hit_full_reg;
  logic [XRSP_W-1:0] hit_saved_reg;
  logic hold_reg;
  logic [1:0] kept_source_reg;
  logic [XRSP_W-1:0] kept_rsp_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      length_reg   <= 0;
      hit_full_reg <= 1'b0;
      hold_reg     <= 1'b0;
    end else begin
      if (buffer_pop) begin
        for (int i = 0; i < PLACES - 1; i++) buffer_reg[i] <= buffer_reg[i+1];
      end
      if (push && length_reg - int'(buffer_pop) < PLACES) begin
        buffer_reg[length_reg-int'(buffer_pop)] <= push_word;
      end
      length_reg <= length_reg + int'(push) - int'(buffer_pop);
      if (hit_load) hit_full_reg <= 1'b1;
      else if (hit_pop) hit_full_reg <= 1'b0;
      hold_reg <= m_rsp_valid && m_rsp_offered && !m_rsp_ready;
    end
    if (hit_load) hit_saved_reg <= hit_word;
    kept_source_reg <= out_source;
    kept_rsp_reg    <= m_rsp;
  end

  // the L1 keeps a place for every response and loads the hit slot only when it is free
  assert property (@(posedge clk) disable iff (rst) push |-> length_reg < PLACES)
  else $error("l1ret: return buffer push without a place");

  assert property (@(posedge clk) disable iff (rst) hit_load |-> !hit_full_reg || hit_pop)
  else $error("l1ret: hit slot loaded over an undelivered hit");

  // occupancy as the request port sees it
  assert property (@(posedge clk) disable iff (rst)
    int'(held_count) == length_reg && hit_valid == hit_full_reg)
  else $error("l1ret: occupancy differs from the responses not yet taken");

  // something is offered exactly while something waits. the sampled reset is part of the
  // property because disable iff sees reset as it is after the edge, so a one-cycle reset
  // would otherwise be checked against shadow state that the same edge clears
  assert property (@(posedge clk) disable iff (rst)
    rst || m_rsp_valid == (hold_reg || release_due != '0 || length_reg != 0 || hit_full_reg))
  else $error("l1ret: response valid differs from the responses waiting");

  // An offer that the core port showed and the core did not take stays, with the same word
  // unless it is a release. One that the merge passed over is chosen afresh.
  assert property (@(posedge clk) disable iff (rst)
    hold_reg |-> out_source == kept_source_reg && (is_release || m_rsp == kept_rsp_reg))
  else $error("l1ret: response changed before it was taken");

  // a due release first, then the return buffer, then the hit slot
  assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && !hold_reg |-> (release_due != '0) ? is_release :
      ((length_reg != 0) ? out_source == OUT_HELD : out_source == OUT_HIT))
  else $error("l1ret: response offered out of order");

  // the release offered is due, one on time ahead of a late one
  assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && !hold_reg && out_source == OUT_RELEASE0 |->
      release_due[0] && !(release_due[1] && !release_late[1] && release_late[0]))
  else $error("l1ret: release 0 offered ahead of an on-time release");

  assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && !hold_reg && out_source == OUT_RELEASE1 |->
      release_due[1] && !(release_due[0] && !release_late[0] && release_late[1]))
  else $error("l1ret: release 1 offered ahead of an on-time release");

  // words offered: the hit slot, the oldest held response, or the release
  assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && out_source == OUT_HIT |-> m_rsp == hit_saved_reg)
  else $error("l1ret: hit response differs from the one loaded");

  assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && out_source == OUT_HELD |-> length_reg != 0 && m_rsp == buffer_reg[0])
  else $error("l1ret: held response out of push order");

  assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && out_source == OUT_RELEASE0 |-> m_rsp == release_word[0+:XRSP_W])
  else $error("l1ret: release 0 word differs");

  assert property (@(posedge clk) disable iff (rst)
    m_rsp_valid && out_source == OUT_RELEASE1 |-> m_rsp == release_word[XRSP_W+:XRSP_W])
  else $error("l1ret: release 1 word differs");

  // exactly the source offered is released or drained when taken
  assert property (@(posedge clk) disable iff (rst)
    hit_drain == hit_pop &&
    release_show == {m_rsp_valid && out_source == OUT_RELEASE1,
                     m_rsp_valid && out_source == OUT_RELEASE0} &&
    release_take == (release_show & {`GCR_MSHRS{m_rsp_ready}}))
  else $error("l1ret: taken response not removed from its source exactly once");

  // Fence drain. A broadcast marks, for its own slot, every response that matches it and is
  // still held at the end of the broadcast cycle: the hit slot, the return buffer and the
  // releases whose release cycle has come, offered or not. A slot's drain bit is high from the
  // second cycle after the broadcast while a response marked for it is held, so each place
  // carries its marks as they stood one cycle earlier as well.
  logic [`GCR_HCTX_W-1:0] buffer_context_reg[PLACES];
  logic buffer_fault_reg[PLACES];
  logic [SLOTS-1:0] buffer_mark_reg[PLACES];
  logic [SLOTS-1:0] buffer_seen_reg[PLACES];
  logic [`GCR_HCTX_W-1:0] hit_context_reg;
  logic hit_fault_reg;
  logic [SLOTS-1:0] hit_mark_reg;
  logic [SLOTS-1:0] hit_seen_reg;
  logic [SLOTS-1:0] release_mark_reg[`GCR_MSHRS];
  logic [SLOTS-1:0] release_seen_reg[`GCR_MSHRS];

  function automatic logic [SLOTS-1:0] marks_for(logic [`GCR_HCTX_W-1:0] held, bit fault);
    return (flush_fence_valid && held_matches(flush_fence, held, fault)) ? flush_slot : '0;
  endfunction

  // a release drains from its release cycle until it is taken
  wire [`GCR_MSHRS-1:0] release_answered = release_due & ~release_take;

  always_ff @(posedge clk) begin
    if (rst) begin
      hit_mark_reg <= '0;
      hit_seen_reg <= '0;
      for (int i = 0; i < PLACES; i++) begin
        buffer_mark_reg[i] <= '0;
        buffer_seen_reg[i] <= '0;
      end
      for (int m = 0; m < `GCR_MSHRS; m++) begin
        release_mark_reg[m] <= '0;
        release_seen_reg[m] <= '0;
      end
    end else begin
      // return buffer in push order, the oldest first
      for (int i = 0; i < PLACES; i++) begin
        automatic int from = i + int'(buffer_pop);
        automatic int length_after = length_reg - int'(buffer_pop);
        if (from < length_reg) begin
          buffer_context_reg[i] <= buffer_context_reg[from];
          buffer_fault_reg[i] <= buffer_fault_reg[from];
          buffer_mark_reg[i] <= buffer_mark_reg[from] |
              marks_for(buffer_context_reg[from], buffer_fault_reg[from]);
          buffer_seen_reg[i] <= buffer_mark_reg[from];
        end else if (push && i == length_after) begin
          buffer_context_reg[i] <= push_context;
          buffer_fault_reg[i] <= push_word[`GCR_XRSP_FAULT];
          buffer_mark_reg[i] <= marks_for(push_context, push_word[`GCR_XRSP_FAULT]);
          buffer_seen_reg[i] <= '0;
        end else begin
          buffer_mark_reg[i] <= '0;
          buffer_seen_reg[i] <= '0;
        end
      end

      if (hit_load) begin
        hit_context_reg <= hit_context;
        hit_fault_reg <= hit_word[`GCR_XRSP_FAULT];
        hit_mark_reg <= marks_for(hit_context, hit_word[`GCR_XRSP_FAULT]);
        hit_seen_reg <= '0;
      end else if (hit_full_reg && !hit_pop) begin
        hit_mark_reg <= hit_mark_reg | marks_for(hit_context_reg, hit_fault_reg);
        hit_seen_reg <= hit_mark_reg;
      end else begin
        hit_mark_reg <= '0;
        hit_seen_reg <= '0;
      end

      for (int m = 0; m < `GCR_MSHRS; m++) begin
        if (release_answered[m]) begin
          release_mark_reg[m] <= release_mark_reg[m] |
              marks_for(release_context[m*`GCR_HCTX_W+:`GCR_HCTX_W],
                        release_word[m*XRSP_W+`GCR_XRSP_FAULT]);
          release_seen_reg[m] <= release_mark_reg[m];
        end else begin
          release_mark_reg[m] <= '0;
          release_seen_reg[m] <= '0;
        end
      end
    end
  end

  logic [SLOTS-1:0] drain_expected;

  always_comb begin
    drain_expected = hit_full_reg ? hit_seen_reg : '0;
    for (int i = 0; i < PLACES; i++) begin
      if (i < length_reg) drain_expected |= buffer_seen_reg[i];
    end
    for (int m = 0; m < `GCR_MSHRS; m++) drain_expected |= release_seen_reg[m];
  end

  assert property (@(posedge clk) disable iff (rst) (fence_drain & ~drain_expected) == '0)
  else $error("l1ret: drain raised for a slot that marked no held response");

  assert property (@(posedge clk) disable iff (rst) (drain_expected & ~fence_drain) == '0)
  else $error("l1ret: a held response marked for a slot does not raise its drain");

endmodule

bind gcr_l1ret gcr_l1ret_chk #(
    .SLOTS(SLOTS)
) u_gcr_l1ret_chk (
    .clk              (clk),
    .rst              (rst),
    .hit_load         (hit_load),
    .hit_word         (hit_word),
    .hit_context      (hit_context),
    .push             (push),
    .push_word        (push_word),
    .push_context     (push_context),
    .release_due      (release_due),
    .release_late     (release_late),
    .release_word     (release_word),
    .release_context  (release_context),
    .release_show     (release_show),
    .release_take     (release_take),
    .m_rsp_valid      (m_rsp_valid),
    .m_rsp_ready      (m_rsp_ready),
    .m_rsp_offered    (m_rsp_offered),
    .m_rsp            (m_rsp),
    .hit_valid        (hit_valid),
    .hit_drain        (hit_drain),
    .held_count       (held_count),
    .out_source       (out_source),
    .flush_fence_valid(flush_fence_valid),
    .flush_fence      (flush_fence),
    .flush_slot       (flush_slot),
    .fence_drain      (fence_drain)
);
