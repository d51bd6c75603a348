`include "gcr_defs.vh"

module gcr_idx #(
    parameter NCORES   = 8,
    parameter NDOMAINS = 16,
    parameter SET_W    = 6
) (
    input wire clk,
    input wire rst,

    // one lane per core request channel, combinational
    // only the vpn bits of the address enter the index
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     NCORES*`GCR_VA_W-1:0] lane_va,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               NCORES-1:0] lane_virt,
    input  wire [   NCORES*`GCR_VMID_W-1:0] lane_vmid,
    input  wire [    NCORES*`GCR_DOM_W-1:0] lane_domain,
    output wire [   NCORES*`GCR_BANK_W-1:0] lane_bank,
    output wire [NCORES*`GCR_SET_W_MAX-1:0] lane_set,
    output wire [ NCORES*`GCR_KEYGEN_W-1:0] lane_keygen,

    // fence lane
    input  wire [    `GCR_VPN_W-1:0] fence_vpn,
    input  wire                      fence_virt,
    input  wire [   `GCR_VMID_W-1:0] fence_vmid,
    input  wire [    `GCR_DOM_W-1:0] fence_domain,
    output wire [   `GCR_BANK_W-1:0] fence_bank,
    output wire [`GCR_SET_W_MAX-1:0] fence_set,

    // entropy
    input  wire        s_entropy_valid,
    output wire        s_entropy_ready,
    input  wire [63:0] s_entropy_data,

    // rekey: draw a shadow key, then ask for the switch op
    input  wire                  rekey_valid,
    output wire                  rekey_ready,
    input  wire [`GCR_DOM_W-1:0] rekey_domain,
    output wire                  switch_valid,
    input  wire                  switch_ready,
    output wire [`GCR_DOM_W-1:0] switch_domain,

    // key state
    output wire [              NDOMAINS-1:0] key_valid,
    output wire [NDOMAINS*`GCR_KEYGEN_W-1:0] key_gen
);

  localparam WORD_W = 64;
  localparam KEY_W = `GCR_KEY_W;
  localparam DOM_W = `GCR_DOM_W;
  localparam GEN_W = `GCR_KEYGEN_W;
  localparam VMID_W = `GCR_VMID_W;
  localparam VPN_W = `GCR_VPN_W;
  localparam VPN_LSB = 12;
  localparam NLANES = NCORES + 1;
  localparam integer LAST_DOMAIN = NDOMAINS - 1;
  localparam [1:0] LAST_WORD = 2'd2;
  localparam KEY_GROUPS = 12;
  localparam GROUP_W = KEY_W / KEY_GROUPS;
  localparam SELECT_GROUPS = KEY_GROUPS + WORD_W / GROUP_W;

  // key draw states
  localparam [1:0] ST_INIT = 2'd0;
  localparam [1:0] ST_IDLE = 2'd1;
  localparam [1:0] ST_DRAW = 2'd2;
  localparam [1:0] ST_SWITCH = 2'd3;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [1:0] word_reg;
  reg [DOM_W-1:0] draw_domain_reg;
  reg [DOM_W-1:0] rekey_domain_reg;
  reg [KEY_W-1:0] shadow_reg;
  reg [NDOMAINS*KEY_W-1:0] key_reg;
  reg [NDOMAINS-1:0] key_valid_reg;
  reg [NDOMAINS*GEN_W-1:0] key_gen_reg;

  wire entropy_fire = s_entropy_valid & s_entropy_ready;
  wire last_word = word_reg == LAST_WORD;
  wire init_write = (state_reg == ST_INIT) & entropy_fire & last_word;
  wire switch_fire = switch_valid & switch_ready;
  wire rekey_fire = rekey_valid & rekey_ready;
  wire [KEY_W-1:0] key_write_data = (state_reg == ST_INIT) ?
      {s_entropy_data, shadow_reg[2*WORD_W-1:0]} : shadow_reg;
  wire [NDOMAINS-1:0] key_write;

  assign s_entropy_ready = ~rst & ((state_reg == ST_INIT) | (state_reg == ST_DRAW));
  assign rekey_ready = ~rst & (state_reg == ST_IDLE);
  assign switch_valid = ~rst & (state_reg == ST_SWITCH);
  assign switch_domain = rekey_domain_reg;

  // draw sequence
  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_INIT: begin
        if (init_write && draw_domain_reg == LAST_DOMAIN[DOM_W-1:0]) begin
          state_next = ST_IDLE;
        end
      end
      ST_IDLE: begin
        if (rekey_fire) begin
          state_next = ST_DRAW;
        end
      end
      ST_DRAW: begin
        if (entropy_fire && last_word) begin
          state_next = ST_SWITCH;
        end
      end
      default: begin
        if (switch_fire) begin
          state_next = ST_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_INIT;
      word_reg <= 2'd0;
      draw_domain_reg <= {DOM_W{1'b0}};
      rekey_domain_reg <= {DOM_W{1'b0}};
    end else begin
      state_reg <= state_next;
      if (entropy_fire) begin
        word_reg <= last_word ? 2'd0 : word_reg + 2'd1;
      end
      if (init_write) begin
        draw_domain_reg <= draw_domain_reg + 1'b1;
      end
      if (rekey_fire) begin
        rekey_domain_reg <= rekey_domain;
      end
    end
  end

  always @(posedge clk) begin
    if (entropy_fire) begin
      shadow_reg[word_reg*WORD_W+:WORD_W] <= s_entropy_data;
    end
  end

  // key table, written by the initial draw or by a switch
  genvar domain;
  generate
    for (domain = 0; domain < NDOMAINS; domain = domain + 1) begin : g_key
      localparam [DOM_W-1:0] DOMAIN = domain;

      assign key_write[domain] = (init_write & (draw_domain_reg == DOMAIN)) |
          (switch_fire & (rekey_domain_reg == DOMAIN));

      always @(posedge clk) begin
        if (key_write[domain]) begin
          key_reg[domain*KEY_W+:KEY_W] <= key_write_data;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          key_valid_reg[domain] <= 1'b0;
          key_gen_reg[domain*GEN_W+:GEN_W] <= {GEN_W{1'b0}};
        end else begin
          if (key_write[domain]) begin
            key_valid_reg[domain] <= 1'b1;
          end
          if (switch_fire && rekey_domain_reg == DOMAIN) begin
            key_gen_reg[domain*GEN_W+:GEN_W] <= key_gen_reg[domain*GEN_W+:GEN_W] + 1'b1;
          end
        end
      end
    end
  endgenerate

  // A domain without a valid key indexes with key value 0. The valid bit masks the table
  // here, so that the lane's decode reads the domain alone.
  wire [NDOMAINS*KEY_W-1:0] key_table;

  generate
    for (domain = 0; domain < NDOMAINS; domain = domain + 1) begin : g_table
      assign key_table[domain*KEY_W+:KEY_W] = key_reg[domain*KEY_W+:KEY_W]
          & {KEY_W{key_valid_reg[domain]}};
    end
  endgenerate

  assign key_valid = key_valid_reg;
  assign key_gen   = key_gen_reg;

  // index lanes, the fence lane last
  wire [NLANES*VPN_W-1:0] all_vpn;
  wire [NLANES-1:0] all_virt;
  wire [NLANES*VMID_W-1:0] all_vmid;
  wire [NLANES*DOM_W-1:0] all_domain;
  wire [NLANES*`GCR_BANK_W-1:0] all_bank;
  wire [NLANES*`GCR_SET_W_MAX-1:0] all_set;

  genvar lane;
  genvar group;
  generate
    for (lane = 0; lane < NCORES; lane = lane + 1) begin : g_core_lane
      assign all_vpn[lane*VPN_W+:VPN_W] = lane_va[lane*`GCR_VA_W+VPN_LSB+:VPN_W];
    end
  endgenerate

  assign all_vpn[NCORES*VPN_W+:VPN_W] = fence_vpn;
  assign all_virt = {fence_virt, lane_virt};
  assign all_vmid = {fence_vmid, lane_vmid};
  assign all_domain = {fence_domain, lane_domain};

  generate
    for (lane = 0; lane < NLANES; lane = lane + 1) begin : g_lane
      wire [ DOM_W-1:0] lane_dom = all_domain[lane*DOM_W+:DOM_W];
      wire [VMID_W-1:0] vmid = all_virt[lane] ? all_vmid[lane*VMID_W+:VMID_W] : {VMID_W{1'b0}};
      wire [ KEY_W-1:0] key;
      wire [WORD_W-1:0] late_permute;

      // The decode is repeated for every group of key bits, each from its own inverted copy
      // of the domain, all under dont_touch so that synthesis neither joins the copies nor
      // shares them with the L1 lookup's load on the domain. Joined, one decode output drove
      // the whole key and the lane missed the clock. The second round's permute key is chosen
      // again by groups of its own, which halves the load on the first round's swap controls.
      for (group = 0; group < SELECT_GROUPS; group = group + 1) begin : g_group
        localparam KEY_LSB = (group < KEY_GROUPS) ? group * GROUP_W
            : 2 * WORD_W + (group - KEY_GROUPS) * GROUP_W;
        (* dont_touch *) wire [DOM_W-1:0] group_domain_n;
        (* dont_touch *) wire [DOM_W-1:0] group_domain;
        (* dont_touch *) wire [NDOMAINS-1:0] group_select;
        (* dont_touch *) wire [GROUP_W-1:0] group_out;
        reg [GROUP_W-1:0] group_key;
        integer d;

        assign group_domain_n = ~lane_dom;
        assign group_domain   = ~group_domain_n;

        for (domain = 0; domain < NDOMAINS; domain = domain + 1) begin : g_select
          localparam [DOM_W-1:0] DOMAIN = domain;
          assign group_select[domain] = &((group_domain & DOMAIN) | (group_domain_n & ~DOMAIN));
        end

        always @* begin
          group_key = {GROUP_W{1'b0}};
          for (d = 0; d < NDOMAINS; d = d + 1) begin
            group_key = group_key
                | ({GROUP_W{group_select[d]}} & key_table[d*KEY_W+KEY_LSB+:GROUP_W]);
          end
        end

        assign group_out = group_key;

        if (group < KEY_GROUPS) begin : g_round_key
          assign key[KEY_LSB+:GROUP_W] = group_out;
        end else begin : g_late
          assign late_permute[(group-KEY_GROUPS)*GROUP_W+:GROUP_W] = group_out;
        end
      end

      // key generation captured with a miss, core lanes only
      if (lane < NCORES) begin : g_keygen
        wire [NDOMAINS-1:0] select;
        reg [GEN_W-1:0] gen;
        integer g;

        for (domain = 0; domain < NDOMAINS; domain = domain + 1) begin : g_select
          localparam [DOM_W-1:0] DOMAIN = domain;
          assign select[domain] = lane_dom == DOMAIN;
        end

        always @* begin
          gen = {GEN_W{1'b0}};
          for (g = 0; g < NDOMAINS; g = g + 1) begin
            gen = gen | ({GEN_W{select[g]}} & key_gen_reg[g*GEN_W+:GEN_W]);
          end
        end

        assign lane_keygen[lane*GEN_W+:GEN_W] = gen;
      end

      gcr_idx_fn #(
          .SET_W(SET_W)
      ) u_fn (
          .vpn(all_vpn[lane*VPN_W+:VPN_W]),
          .vmid(vmid),
          .key(key),
          .late_permute(late_permute),
          .bank(all_bank[lane*`GCR_BANK_W+:`GCR_BANK_W]),
          .set(all_set[lane*`GCR_SET_W_MAX+:`GCR_SET_W_MAX])
      );
    end
  endgenerate

  assign lane_bank  = all_bank[NCORES*`GCR_BANK_W-1:0];
  assign lane_set   = all_set[NCORES*`GCR_SET_W_MAX-1:0];
  assign fence_bank = all_bank[NCORES*`GCR_BANK_W+:`GCR_BANK_W];
  assign fence_set  = all_set[NCORES*`GCR_SET_W_MAX+:`GCR_SET_W_MAX];

endmodule
