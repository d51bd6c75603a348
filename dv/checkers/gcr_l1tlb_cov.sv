`include "gcr_defs.vh"

module gcr_l1tlb_cov #(
    parameter L1_ENTRIES = 32,
    parameter NDOMAINS   = 16,
    parameter SLOTS      = 16
) (
    input wire clk,
    input wire rst,

    input wire                   s_req_valid,
    input wire                   s_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_XREQ_W-1:0] s_req,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire [             NDOMAINS-1:0] ct_enable,
    input wire [NDOMAINS*`GCR_CT_DL_W-1:0] ct_deadline,

    input wire [             `GCR_MSHRS-1:0] ct_pending,
    input wire [`GCR_MSHRS*`GCR_CT_DL_W-1:0] ct_remain,
    input wire [             `GCR_MSHRS-1:0] ct_peer_pending,
    input wire [`GCR_MSHRS*`GCR_CT_DL_W-1:0] ct_peer_remain,

    input wire overrun_valid,

    // response at the core port and its source in the return path
    input wire       m_rsp_valid,
    input wire       m_rsp_offered,
    input wire       m_rsp_release,
    input wire [1:0] rsp_source,

    // discard hold and held releases; the hold is each mshr's part for the next cycle
    input wire [      `GCR_MSHRS-1:0] mshr_hold_next,
    input wire [      `GCR_MSHRS-1:0] release_held,
    input wire [      `GCR_MSHRS-1:0] release_due,
    input wire [      `GCR_MSHRS-1:0] release_show,
    input wire [      `GCR_MSHRS-1:0] release_take,
    input wire [      `GCR_MSHRS-1:0] release_shown,
    input wire [`GCR_MSHRS*SLOTS-1:0] release_mark,
    input wire [`GCR_MSHRS*SLOTS-1:0] release_mark_next,

    // cam lookups, fills and fences
    input wire                   lookup_valid,
    input wire                   lookup_hit,
    input wire [`GCR_SIZE_W-1:0] lookup_size,
    input wire [ L1_ENTRIES-1:0] fill_target,
    input wire [`GCR_SIZE_W-1:0] fill_size,
    input wire                   flush_fence_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_FENCE_W-1:0] flush_fence,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  L1_ENTRIES-1:0] fence_match,
    input wire [  L1_ENTRIES-1:0] entry_valid,
    input wire [  `GCR_VPN_W-1:0] entry_vpn   [L1_ENTRIES],
    input wire [ `GCR_KIND_W-1:0] entry_kind  [L1_ENTRIES],
    input wire [ `GCR_SIZE_W-1:0] entry_size  [L1_ENTRIES],

    // re-send reasons of l1 hits and l2 responses
    input wire hit_checked,
    input wire hit_first_fault,
    input wire hit_first_update,
    input wire hit_gstage_fault,
    input wire hit_gstage_ad,
    input wire req_gadue,
    input wire rsp_checked,
    input wire rsp_first_update,
    input wire rsp_gstage_update,
    input wire rsp_gstage_no_gpa,
    input wire rsp_implicit_update,
    input wire rsp_update_retry,
    input wire rsp_final_fault,
    input wire [L1_ENTRIES-1:0] fill_duplicate,

    // answers of detached work
    input wire detached_answer,
    input wire detached_response,
    input wire [`GCR_MSHRS-1:0] detach_waiting,
    input wire [`GCR_MSHRS-1:0] detach_sent,

    // private-on-miss requests sent
    input wire [             `GCR_MSHRS-1:0] l2req_sent,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GCR_MSHRS*`GCR_L2REQ_W-1:0] l2req
    /* verilator lint_on UNUSEDSIGNAL */
);

  wire [`GCR_DOM_W-1:0] domain = s_req[`GCR_XREQ_DOM];
  wire [`GCR_CT_DL_W-1:0] deadline = ct_deadline[`GCR_CT_DL_W*domain+:`GCR_CT_DL_W];
  localparam int DOMAIN_SEL_W = (NDOMAINS > 1) ? $clog2(NDOMAINS) : 1;
  wire paced = int'(domain) < NDOMAINS && ct_enable[domain[DOMAIN_SEL_W-1:0]];

  // a pending release falls in the cycle now plus its remaining count
  logic collides;
  logic release_next;

  always_comb begin
    collides = 1'b0;
    release_next = 1'b0;
    for (int m = 0; m < `GCR_MSHRS; m++) begin
      collides = collides
        || (ct_pending[m] && ct_remain[`GCR_CT_DL_W*m+:`GCR_CT_DL_W] == deadline)
        || (ct_peer_pending[m] && ct_peer_remain[`GCR_CT_DL_W*m+:`GCR_CT_DL_W] == deadline);
      release_next = release_next
        || (ct_pending[m] && ct_remain[`GCR_CT_DL_W*m+:`GCR_CT_DL_W] == 16'd1)
        || (ct_peer_pending[m] && ct_peer_remain[`GCR_CT_DL_W*m+:`GCR_CT_DL_W] == 16'd1);
    end
  end

  c_ct_release_collision :
  cover property (@(posedge clk) disable iff (rst)
    s_req_valid && !s_req_ready && paced && deadline > 16'd1 && collides);

  c_ct_hold_before_release :
  cover property (@(posedge clk) disable iff (rst) s_req_valid && !s_req_ready && release_next);

  c_ct_overrun : cover property (@(posedge clk) disable iff (rst) overrun_valid);

  // A response that the merge passed over for the other l1's, and an on-time release offered
  // at the core port in the next cycle. The second point takes a passed-over response from
  // the return buffer.
  localparam [1:0] SOURCE_HELD = 2'd1;

  logic passed_before;
  logic passed_held_before;

  always_ff @(posedge clk) begin
    if (rst) begin
      passed_before      <= 1'b0;
      passed_held_before <= 1'b0;
    end else begin
      passed_before      <= m_rsp_valid && !m_rsp_offered;
      passed_held_before <= m_rsp_valid && !m_rsp_offered && rsp_source == SOURCE_HELD;
    end
  end

  c_release_after_pass : cover property (@(posedge clk) disable iff (rst)
    passed_before && m_rsp_valid && m_rsp_offered && m_rsp_release);

  c_pass_from_held : cover property (@(posedge clk) disable iff (rst)
    passed_held_before && m_rsp_valid && m_rsp_offered && m_rsp_release);

  // The discard hold of an mshr ends in its release cycle, the cycle in which its count
  // reaches zero, with the release kept off the port or offered and not taken.
  logic [`GCR_MSHRS-1:0] hold_own;
  logic [`GCR_MSHRS-1:0] hold_own_before;
  logic [`GCR_MSHRS-1:0] due_before;
  logic [`GCR_MSHRS-1:0] hold_end_at_release;
  logic [`GCR_MSHRS-1:0] release_marked;

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_own        <= '0;
      hold_own_before <= '0;
      due_before      <= '0;
    end else begin
      hold_own        <= mshr_hold_next;
      hold_own_before <= hold_own;
      due_before      <= release_due;
    end
  end

  always_comb begin
    hold_end_at_release = hold_own_before & ~hold_own & release_held & release_due & ~due_before;
    for (int m = 0; m < `GCR_MSHRS; m++) begin
      release_marked[m] = (release_mark_next[m*SLOTS+:SLOTS] & ~release_mark[m*SLOTS+:SLOTS]) != '0;
    end
  end

  c_hold_end_unshown : cover property (@(posedge clk) disable iff (rst)
    (hold_end_at_release & ~release_show) != '0);
  c_hold_end_offered : cover property (@(posedge clk) disable iff (rst)
    (hold_end_at_release & release_show & ~release_take) != '0);

  // a fence marks a due release that had not been offered by the end of the broadcast cycle
  c_drain_due_unshown : cover property (@(posedge clk) disable iff (rst)
    (release_marked & release_due & ~release_shown) != '0);

  // overlaps of a fill and private-on-miss requests
  logic [`GCR_MSHRS-1:0] private_on_miss;
  logic fill_over_larger;
  logic fill_over_4k;

  always_comb begin
    for (int m = 0; m < `GCR_MSHRS; m++) begin
      // only the forced and private bits are read
      /* verilator lint_off UNUSEDSIGNAL */
      logic [`GCR_L2REQ_W-1:0] request;
      logic [`GCR_PACC_W-1:0] access;
      /* verilator lint_on UNUSEDSIGNAL */
      request = l2req[m*`GCR_L2REQ_W+:`GCR_L2REQ_W];
      access = request[`GCR_L2REQ_PACC];
      private_on_miss[m] = l2req_sent[m] && access[`GCR_PACC_PRIVATE] && !request[`GCR_L2REQ_FORCED];
    end
    fill_over_larger = 1'b0;
    fill_over_4k = 1'b0;
    for (int i = 0; i < L1_ENTRIES; i++) begin
      if (fill_duplicate[i] && entry_size[i] > fill_size) fill_over_larger = 1'b1;
      if (fill_duplicate[i] && entry_size[i] == `GCR_SIZE_4K) fill_over_4k = 1'b1;
    end
  end

  // 64 KiB entries
  c_l1_hit_64k :
  cover property (@(posedge clk) disable iff (rst)
    lookup_valid && lookup_hit && lookup_size == `GCR_SIZE_64K);

  // 256 TiB entries
  c_l1_hit_256t :
  cover property (@(posedge clk) disable iff (rst)
    lookup_valid && lookup_hit && lookup_size == `GCR_SIZE_256T);

  c_l1_64k_replaces_4k :
  cover property (@(posedge clk) disable iff (rst)
    fill_target != '0 && fill_over_4k && fill_size == `GCR_SIZE_64K);

  // the stored page is the walked one; an address fence of a VS entry under hfence.gvma
  // removes it whatever the address and does not count
  wire [`GCR_VPN_W-1:0] fence_vpn = flush_fence[`GCR_FENCE_VPN];
  wire by_gpa = flush_fence[`GCR_FENCE_TYPE] == `GCR_FENCE_GVMA
             || flush_fence[`GCR_FENCE_TYPE] == 2'd3;
  logic fence_other_page;

  always_comb begin
    fence_other_page = 1'b0;
    for (int i = 0; i < L1_ENTRIES; i++) begin
      if (entry_valid[i] && fence_match[i] && entry_size[i] == `GCR_SIZE_64K
          && !(by_gpa && entry_kind[i] == `GCR_KIND_VS)
          && fence_vpn[`GCR_VPN_W-1:4] == entry_vpn[i][`GCR_VPN_W-1:4]
          && fence_vpn[3:0] != entry_vpn[i][3:0]) begin
        fence_other_page = 1'b1;
      end
    end
  end

  // re-send reasons
  c_l1_hit_first_update : cover property (@(posedge clk) disable iff (rst)
    hit_checked && hit_first_update);
  c_l1_hit_gstage_update : cover property (@(posedge clk) disable iff (rst)
    hit_checked && !hit_first_fault && hit_gstage_fault && hit_gstage_ad && req_gadue);
  c_l1_hit_gstage_gpa : cover property (@(posedge clk) disable iff (rst)
    hit_checked && !hit_first_fault && hit_gstage_fault && !(hit_gstage_ad && req_gadue));
  c_l1_rsp_first_update : cover property (@(posedge clk) disable iff (rst)
    rsp_checked && rsp_first_update);
  c_l1_rsp_gstage_update : cover property (@(posedge clk) disable iff (rst)
    rsp_checked && rsp_gstage_update);
  c_l1_rsp_gstage_gpa : cover property (@(posedge clk) disable iff (rst)
    rsp_checked && rsp_gstage_no_gpa);
  c_l1_rsp_abit : cover property (@(posedge clk) disable iff (rst)
    rsp_checked && rsp_implicit_update);
  c_l1_rsp_update_retry : cover property (@(posedge clk) disable iff (rst)
    rsp_checked && rsp_update_retry);
  c_l1_rsp_final_fault : cover property (@(posedge clk) disable iff (rst)
    rsp_checked && rsp_final_fault);

  c_l1_private_on_miss : cover property (@(posedge clk) disable iff (rst) private_on_miss != '0);
  c_l1_fill_over_larger : cover property (@(posedge clk) disable iff (rst)
    fill_target != '0 && fill_over_larger);

  // a detached mshr answers its request, and a detached response reaches the core
  c_l1_detached_answer : cover property (@(posedge clk) disable iff (rst) detached_answer);
  c_l1_detached_response : cover property (@(posedge clk) disable iff (rst) detached_response);

  // a request waiting for its grant is detached by a mark, and granted in the mark cycle
  c_l1_detach_waiting : cover property (@(posedge clk) disable iff (rst) |detach_waiting);
  c_l1_detach_grant_at_mark : cover property (@(posedge clk) disable iff (rst)
    |(detach_waiting & l2req_sent));

  // a fence detaches an mshr whose request has gone to the l2
  c_l1_detach_sent : cover property (@(posedge clk) disable iff (rst) |detach_sent);

  c_l1_fence_64k_other_page :
  cover property (@(posedge clk) disable iff (rst)
    flush_fence_valid && flush_fence[`GCR_FENCE_AV] && fence_other_page);

endmodule

bind gcr_l1tlb gcr_l1tlb_cov #(
    .L1_ENTRIES(L1_ENTRIES),
    .NDOMAINS  (NDOMAINS),
    .SLOTS     (SLOTS)
) u_l1tlb_cov (
    .clk            (clk),
    .rst            (rst),
    .s_req_valid    (s_req_valid),
    .s_req_ready    (s_req_ready),
    .s_req          (s_req),
    .ct_enable      (ct_enable),
    .ct_deadline    (ct_deadline),
    .ct_pending     (ct_pending),
    .ct_remain      (ct_remain),
    .ct_peer_pending(ct_peer_pending),
    .ct_peer_remain (ct_peer_remain),
    .overrun_valid  (overrun_valid),
    .m_rsp_valid    (m_rsp_valid),
    .m_rsp_offered  (m_rsp_offered),
    .m_rsp_release  (m_rsp_release),
    .rsp_source     (u_ret.out_source),
    .mshr_hold_next   (hold_next),
    .release_held     (mshr_held),
    .release_due      (mshr_due),
    .release_show     (release_show),
    .release_take     (release_take),
    .release_shown    (mshr_shown_reg),
    .release_mark     (u_ret.release_mark_reg),
    .release_mark_next(u_ret.release_mark_next),
    .lookup_valid     (u_cam.lookup_valid),
    .lookup_hit       (u_cam.lookup_hit),
    .lookup_size      (u_cam.lookup_size),
    .fill_target      (u_cam.fill_target),
    .fill_size        (u_cam.fill_size),
    .flush_fence_valid(flush_fence_valid),
    .flush_fence      (flush_fence),
    .fence_match      (u_cam.fence_match),
    .entry_valid      (u_cam.valid_reg),
    .entry_vpn        (u_cam.vpn_reg),
    .entry_kind       (u_cam.kind_reg),
    .entry_size       (u_cam.size_reg),
    .hit_checked        (accept & lookup_needed & lookup_hit),
    .hit_first_fault    (hit_first_fault),
    .hit_first_update   (hit_first_update),
    .hit_gstage_fault   (hit_gstage_fault),
    .hit_gstage_ad      (hit_gstage_ad),
    .req_gadue          (req_gadue),
    .rsp_checked        (rsp_active & ~rsp_retry & ~rsp_discard),
    .rsp_first_update   (u_rsp.first_update),
    .rsp_gstage_update  (u_rsp.gstage_update),
    .rsp_gstage_no_gpa  (u_rsp.gstage_no_gpa),
    .rsp_implicit_update(u_rsp.implicit_update),
    .rsp_update_retry   (u_rsp.update_retry),
    .rsp_final_fault    (u_rsp.final_walk & (u_rsp.first_ad | u_rsp.gstage_ad)
                         & rsp_word[`GCR_XRSP_FAULT]),
    .fill_duplicate     (u_cam.duplicate),
    .detached_answer    (rsp_accept & mshr_detach_reg[rsp_index]),
    .detached_response  (rsp_accept & s_l2rsp[`GCR_L2RSP_DETACH]),
    .detach_waiting     (mshr_sending & fence_mark & ~mshr_sent_detach_reg),
    .detach_sent        (mshr_busy & ~mshr_sending & fence_mark & ~mshr_detach_reg),
    .l2req_sent         (m_l2req_valid & m_l2req_ready),
    .l2req              (m_l2req)
);
