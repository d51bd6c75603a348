`include "gcr_defs.vh"

// A/D update sequencer, bound into the one the walker drives, so its inputs are the walker's
// own stale mark, start and pte checks. The counts follow one update from its start.
module gcr_fv_walk_ad_seq (
    input wire clk,
    input wire rst,

    input wire                      s_start,
    input wire [     `GCR_PA_W-1:0] s_addr,
    input wire [`GCR_PTE_WIDTH-1:0] s_value,
    input wire                      stale,
    input wire                      recheck_ok,
    input wire                      m_busy,
    input wire                      m_done,
    input wire                      outcome_ok,
    input wire                      outcome_fault,
    input wire                      outcome_retry,
    input wire                      outcome_abort,
    input wire [`GCR_PTE_WIDTH-1:0] m_value,

    input wire                      m_ar_valid,
    input wire                      m_ar_ready,
    input wire [     `GCR_PA_W-1:0] m_ar_addr,
    input wire                      m_r_valid,
    input wire                      m_r_ready,
    input wire [`GCR_PTE_WIDTH-1:0] m_r_data,
    input wire [               1:0] m_r_resp,

    input wire                      m_aw_valid,
    input wire                      m_aw_ready,
    input wire [     `GCR_PA_W-1:0] m_aw_addr,
    input wire [`GCR_PTE_WIDTH-1:0] m_aw_data,
    input wire                      m_b_valid,
    input wire                      m_b_ready,
    input wire [               1:0] m_b_resp,
    input wire                      m_write_out
);

  localparam PTE_W = `GCR_PTE_WIDTH;

  wire [PTE_W-1:0] bit_a = {{(PTE_W - 1) {1'b0}}, 1'b1} << `GCR_PTE_A;
  wire [PTE_W-1:0] bit_d = {{(PTE_W - 1) {1'b0}}, 1'b1} << `GCR_PTE_D;
  wire [PTE_W-1:0] ad_mask = bit_a | bit_d;

  wire start = s_start && !m_busy;
  wire ar_taken = m_ar_valid && m_ar_ready;
  wire r_taken = m_r_valid && m_r_ready;
  wire aw_taken = m_aw_valid && m_aw_ready;
  wire b_taken = m_b_valid && m_b_ready;
  wire r_exokay = (m_r_resp == `GCR_RESP_EXOKAY);
  wire b_exokay = (m_b_resp == `GCR_RESP_EXOKAY);
  wire b_lost = (m_b_resp == `GCR_RESP_OKAY);

  // state of the update under way
  reg               stale_seen_reg;
  reg  [       1:0] reads_reg;
  reg  [       1:0] writes_reg;
  reg  [       1:0] lost_reg;
  reg  [       1:0] changes_reg;
  reg               rejected_reg;
  reg  [PTE_W-1:0]  used_reg;
  reg  [`GCR_PA_W-1:0] pte_addr_reg;
  wire              r_changed = r_taken && r_exokay && (m_r_data != used_reg);

  // transactions out, and the monitor of the last exclusive read
  reg               read_out_reg;
  reg               write_out_reg;
  reg  [`GCR_PA_W-1:0] read_addr_reg;
  reg               armed_reg;
  reg  [`GCR_PA_W-1:0] exclusive_addr_reg;
  reg  [PTE_W-1:0]  exclusive_data_reg;
  reg  [PTE_W-1:0]  written_reg;

  // responses of the last cycle
  reg               r_fault_last;
  reg               r_same_last;
  reg               r_change_taken_last;
  reg               r_change_end_last;
  reg               b_ok_last;
  reg               b_fault_last;
  reg               b_repeat_last;
  reg               b_end_last;

  always @(posedge clk) begin
    if (rst) begin
      stale_seen_reg <= 1'b0;
      reads_reg      <= 2'd0;
      writes_reg     <= 2'd0;
      lost_reg       <= 2'd0;
      changes_reg    <= 2'd0;
      rejected_reg   <= 1'b0;
      read_out_reg   <= 1'b0;
      write_out_reg  <= 1'b0;
      armed_reg      <= 1'b0;
    end else if (start) begin
      stale_seen_reg <= stale;
      reads_reg      <= 2'd0;
      writes_reg     <= 2'd0;
      lost_reg       <= 2'd0;
      changes_reg    <= 2'd0;
      rejected_reg   <= 1'b0;
      armed_reg      <= 1'b0;
    end else begin
      if (stale) stale_seen_reg <= 1'b1;
      if (ar_taken) reads_reg <= reads_reg + 2'd1;
      if (aw_taken) writes_reg <= writes_reg + 2'd1;
      if (b_taken && b_lost) lost_reg <= lost_reg + 2'd1;
      if (r_changed) changes_reg <= changes_reg + 2'd1;
      if (r_changed && !recheck_ok) rejected_reg <= 1'b1;
      if (ar_taken) read_out_reg <= 1'b1;
      else if (r_taken) read_out_reg <= 1'b0;
      if (aw_taken) write_out_reg <= 1'b1;
      else if (b_taken) write_out_reg <= 1'b0;
      if (r_taken) armed_reg <= r_exokay;
      else if (aw_taken) armed_reg <= 1'b0;
    end

    if (start) begin
      used_reg     <= s_value;
      pte_addr_reg <= s_addr;
    end else if (r_changed) begin
      used_reg <= m_r_data;
    end
    if (ar_taken) read_addr_reg <= m_ar_addr;
    if (r_taken) begin
      exclusive_addr_reg <= read_addr_reg;
      exclusive_data_reg <= m_r_data;
    end
    if (aw_taken) written_reg <= m_aw_data;

    r_fault_last        <= !rst && r_taken && !r_exokay && !stale;
    r_same_last         <= !rst && r_taken && r_exokay && !r_changed && !stale;
    r_change_taken_last <= !rst && r_changed && recheck_ok && changes_reg == 2'd0 && !stale;
    r_change_end_last   <= !rst && r_changed && (!recheck_ok || changes_reg != 2'd0) && !stale;
    b_ok_last           <= !rst && b_taken && b_exokay && !stale;
    b_fault_last        <= !rst && b_taken && m_b_resp[1] && !stale;
    b_repeat_last       <= !rst && b_taken && b_lost && lost_reg == 2'd0 && !stale;
    b_end_last          <= !rst && b_taken && b_lost && lost_reg != 2'd0 && !stale;
  end

  wire stale_mark = stale || stale_seen_reg;

  always @(*) begin
    if (!rst) begin
      // nothing exclusive is offered once the walk is stale, until the next update
      if (stale_mark) begin
        assert (!m_ar_valid && !m_aw_valid);
      end

      // one transaction at a time
      if (m_ar_valid) begin
        assert (!read_out_reg && !write_out_reg && !m_aw_valid);
        assert (m_ar_addr == pte_addr_reg);
      end
      if (m_aw_valid) begin
        assert (!read_out_reg && !write_out_reg);
      end

      // the write goes to the last exclusive read answered EXOKAY, with its value and A/D
      if (m_aw_valid) begin
        assert (armed_reg);
        assert (m_aw_addr == exclusive_addr_reg);
        assert ((m_aw_data & ~ad_mask) == (exclusive_data_reg & ~ad_mask));
        assert ((m_aw_data & exclusive_data_reg) == exclusive_data_reg);
        assert ((m_aw_data & bit_a) == bit_a);
      end

      // two exclusive pairs at most, the second only after a lost monitor
      if (m_ar_valid) begin
        assert (reads_reg < 2'd2 && reads_reg == lost_reg);
      end
      if (m_aw_valid) begin
        assert (writes_reg + 2'd1 == reads_reg);
        assert (changes_reg < 2'd2 && !rejected_reg);
      end
      if (m_done && !stale_mark && (changes_reg == 2'd2 || lost_reg == 2'd2 || rejected_reg)) begin
        assert (outcome_retry);
      end
      if (m_done && outcome_abort) begin
        assert (stale_seen_reg);
      end

      // an issued write waits for its response
      if (write_out_reg) begin
        assert (m_busy && !m_done && m_write_out && m_b_ready);
      end
      if (m_done) begin
        assert (!read_out_reg);
      end
      assert (m_write_out == write_out_reg);

      // response codes
      if (r_fault_last || b_fault_last) begin
        assert (m_done && outcome_fault);
      end
      if (r_same_last || r_change_taken_last) begin
        assert (m_aw_valid || stale);
      end
      if (r_change_end_last || b_end_last) begin
        assert (m_done && outcome_retry);
      end
      if (b_repeat_last) begin
        assert (m_ar_valid || stale);
      end
      if (b_ok_last) begin
        assert (m_done && outcome_ok && m_value == written_reg);
      end
      if (m_done && outcome_ok) begin
        assert (b_ok_last);
      end
    end
  end

endmodule

// The walker around it: one transaction out at a time, the fence wait, and what the walk
// makes of an update's end.
module gcr_fv_walk_ad (
    input wire clk,
    input wire rst,

    input wire                      m_ar_valid,
    input wire                      m_ar_ready,
    input wire                      m_ar_lock,
    input wire                      m_r_valid,
    input wire                      m_r_ready,
    input wire [`GCR_PTE_WIDTH-1:0] m_r_data,
    input wire [               1:0] m_r_resp,
    input wire                      m_aw_valid,
    input wire                      m_aw_ready,
    input wire [`GCR_PTE_WIDTH-1:0] m_aw_data,
    input wire                      m_b_valid,
    input wire                      m_b_ready,
    input wire [               1:0] m_b_resp,
    input wire                      m_fence_wait,
    input wire                      m_wres_valid,
    input wire                      s_walk_ready,

    input wire                      stale,
    input wire                      fence_hit,
    input wire                      restart,
    input wire                      finish,
    input wire                      update_start,
    input wire [`GCR_PTE_WIDTH-1:0] update_value,
    input wire                      recheck_ok,
    input wire                      update_done,
    input wire                      update_fault,
    input wire                      update_retry,
    input wire [ `GCR_STATUS_W-1:0] res_status,
    input wire                      res_uretry
);

  localparam PTE_W = `GCR_PTE_WIDTH;

  reg init_reg = 1'b1;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  // reset in the first cycle
  always @(*) begin
    if (init_reg) assume (rst);
  end

  wire [PTE_W-1:0] ad_mask = ({{(PTE_W - 1) {1'b0}}, 1'b1} << `GCR_PTE_A) |
      ({{(PTE_W - 1) {1'b0}}, 1'b1} << `GCR_PTE_D);

  reg read_out_reg;
  reg write_out_reg;
  reg fault_last;
  reg retry_last;

  wire aw_taken = m_aw_valid && m_aw_ready;
  wire r_taken = m_r_valid && m_r_ready;
  wire b_taken = m_b_valid && m_b_ready;

  // the last read's value, and the exclusive reads, lost monitors and changes of an update
  reg [PTE_W-1:0] exclusive_data_reg;
  reg [PTE_W-1:0] update_used_reg;
  reg [      1:0] update_reads_reg;
  reg [      1:0] update_lost_reg;
  reg [      1:0] update_changes_reg;
  reg             update_rejected_reg;
  reg [      1:0] update_end_reg;
  reg [      1:0] update_fail_reg;
  reg             lost_first_reg;

  wire exclusive_r = r_taken && m_ar_lock;
  wire changed = exclusive_r && (m_r_resp == `GCR_RESP_EXOKAY) && (m_r_data != update_used_reg);
  wire lost = b_taken && (m_b_resp == `GCR_RESP_OKAY);
  wire update_end = !stale && ((changed && (update_changes_reg != 2'd0 || !recheck_ok)) ||
      (lost && update_lost_reg != 2'd0));
  wire update_fail = !stale && ((exclusive_r && m_r_resp != `GCR_RESP_EXOKAY) ||
      (b_taken && m_b_resp[1]));

  always @(posedge clk) begin
    if (r_taken) exclusive_data_reg <= m_r_data;
    if (update_start) update_used_reg <= update_value;
    else if (changed) update_used_reg <= m_r_data;
    if (rst || update_start) begin
      update_reads_reg    <= 2'd0;
      update_lost_reg     <= 2'd0;
      update_changes_reg  <= 2'd0;
      update_rejected_reg <= 1'b0;
    end else begin
      if (m_ar_valid && m_ar_ready && m_ar_lock) update_reads_reg <= update_reads_reg + 2'd1;
      if (lost) update_lost_reg <= update_lost_reg + 2'd1;
      if (changed) update_changes_reg <= update_changes_reg + 2'd1;
      if (changed && !recheck_ok) update_rejected_reg <= 1'b1;
    end
    update_end_reg  <= rst ? 2'b00 : {update_end_reg[0], update_end};
    update_fail_reg <= rst ? 2'b00 : {update_fail_reg[0], update_fail};
    lost_first_reg  <= !rst && lost && update_lost_reg == 2'd0 && !stale;
  end

  always @(posedge clk) begin
    if (rst) begin
      read_out_reg  <= 1'b0;
      write_out_reg <= 1'b0;
    end else begin
      if (m_ar_valid && m_ar_ready) read_out_reg <= 1'b1;
      else if (m_r_valid && m_r_ready) read_out_reg <= 1'b0;
      if (aw_taken) write_out_reg <= 1'b1;
      else if (m_b_valid && m_b_ready) write_out_reg <= 1'b0;
    end
    fault_last <= !rst && update_done && update_fault && !stale;
    retry_last <= !rst && update_done && update_retry && !stale;
  end

  // the memory answers only what it accepted, and is reset with the walker (AXI4, reset
  // clause of the interface specification)
  always @(*) begin
    if (!rst) begin
      if (m_r_valid) assume (read_out_reg);
      if (m_b_valid) assume (write_out_reg);
    end
  end

  always @(*) begin
    if (!rst) begin
      // one transaction at a time, read or write
      if (m_ar_valid) begin
        assert (!read_out_reg && !write_out_reg && !m_aw_valid);
      end
      if (m_aw_valid) begin
        assert (!read_out_reg && !write_out_reg);
      end

      if (stale) begin
        assert (!m_ar_valid && !m_aw_valid);
      end

      // a fence waits for every write a walk it marks has out, and for nothing else
      if ((write_out_reg || aw_taken) && (stale || fence_hit)) begin
        assert (m_fence_wait);
      end
      if (m_fence_wait) begin
        assert ((write_out_reg || aw_taken) && (stale || fence_hit));
      end

      // no result, restart or new walk with a write out
      if (m_wres_valid) begin
        assert (!write_out_reg && !read_out_reg);
      end
      if (restart || s_walk_ready) begin
        assert (!write_out_reg);
      end

      // a failed update is an access fault of the walk, a retry an OK result with the flag
      if (fault_last) begin
        assert (finish && res_status == `GCR_ST_AF && !res_uretry);
      end
      if (retry_last) begin
        assert (finish && res_status == `GCR_ST_OK && res_uretry);
      end

      // write value, pair bound and response codes at the walker's ports
      if (m_aw_valid) begin
        assert ((m_aw_data & ~ad_mask) == (exclusive_data_reg & ~ad_mask));
        assert ((m_aw_data & exclusive_data_reg) == exclusive_data_reg);
        assert (m_aw_data[`GCR_PTE_A]);
        assert (update_changes_reg < 2'd2 && !update_rejected_reg);
      end
      if (m_ar_valid && m_ar_lock) begin
        assert (update_reads_reg < 2'd2 && update_reads_reg == update_lost_reg);
      end
      if (update_end_reg[1]) begin
        assert (restart || (finish && res_uretry && res_status == `GCR_ST_OK));
      end
      if (update_fail_reg[1]) begin
        assert (restart || (finish && !res_uretry && res_status == `GCR_ST_AF));
      end
      if (lost_first_reg) begin
        assert ((m_ar_valid && m_ar_lock) || stale);
      end
      if (write_out_reg) begin
        assert (m_b_ready);
      end
    end
  end

endmodule

bind gcr_walk_ad gcr_fv_walk_ad_seq u_walk_ad_prop (
    .clk          (clk),
    .rst          (rst),
    .s_start      (s_start),
    .s_addr       (s_addr),
    .s_value      (s_value),
    .stale        (stale),
    .recheck_ok   (recheck_ok),
    .m_busy       (m_busy),
    .m_done       (m_done),
    .outcome_ok   (m_outcome == OUT_OK),
    .outcome_fault(m_outcome == OUT_FAULT),
    .outcome_retry(m_outcome == OUT_RETRY),
    .outcome_abort(m_outcome == OUT_ABORT),
    .m_value      (m_value),
    .m_ar_valid   (m_ar_valid),
    .m_ar_ready   (m_ar_ready),
    .m_ar_addr    (m_ar_addr),
    .m_r_valid    (m_r_valid),
    .m_r_ready    (m_r_ready),
    .m_r_data     (m_r_data),
    .m_r_resp     (m_r_resp),
    .m_aw_valid   (m_aw_valid),
    .m_aw_ready   (m_aw_ready),
    .m_aw_addr    (m_aw_addr),
    .m_aw_data    (m_aw_data),
    .m_b_valid    (m_b_valid),
    .m_b_ready    (m_b_ready),
    .m_b_resp     (m_b_resp),
    .m_write_out  (m_write_out)
);

bind gcr_walk gcr_fv_walk_ad u_walk_prop (
    .clk          (clk),
    .rst          (rst),
    .m_ar_valid   (m_ar_valid),
    .m_ar_ready   (m_ar_ready),
    .m_ar_lock    (m_ar_lock),
    .m_r_valid    (m_r_valid),
    .m_r_ready    (m_r_ready),
    .m_r_data     (m_r_data),
    .m_r_resp     (m_r_resp),
    .m_aw_valid   (m_aw_valid),
    .m_aw_ready   (m_aw_ready),
    .m_aw_data    (m_aw_data),
    .m_b_valid    (m_b_valid),
    .m_b_ready    (m_b_ready),
    .m_b_resp     (m_b_resp),
    .m_fence_wait (m_fence_wait),
    .m_wres_valid (m_wres_valid),
    .s_walk_ready (s_walk_ready),
    .stale        (stale_reg),
    .fence_hit    (fence_hit),
    .restart      (state_reg == ST_START),
    .finish       (state_reg == ST_FINISH),
    .update_start (update_start),
    .update_value (gwrite_reg ? gleaf_pte_reg : leaf_pte_reg),
    .recheck_ok   (recheck_ok),
    .update_done  (update_done),
    .update_fault (update_outcome == UPD_FAULT),
    .update_retry (update_outcome != UPD_OK && update_outcome != UPD_FAULT),
    .res_status   (res_reg[`GCR_XRES_STATUS]),
    .res_uretry   (res_reg[`GCR_XRES_URETRY])
);
