`include "gcr_defs.vh"

// one parameter point: nine index units (set widths 1 to 9) on the same stimulus
module idx_env #(
    parameter int NCORES   = 2,
    parameter int NDOMAINS = 2,
    parameter int ENV_ID   = 0
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int          errors
);

  localparam int SETW_MIN = 1;
  localparam int SETW_MAX = 9;
  localparam int NDUTS = SETW_MAX - SETW_MIN + 1;
  localparam int DOM_W = `GCR_DOM_W;
  localparam int KEY_W = `GCR_KEY_W;
  localparam int GEN_W = `GCR_KEYGEN_W;
  localparam int MAX_REPORTS = 20;

  // the specification's table, S[0] first
  localparam logic [3:0] SBOX[16] = '{
      4'hC,
      4'h5,
      4'h6,
      4'hB,
      4'h9,
      4'h0,
      4'hA,
      4'hD,
      4'h3,
      4'hE,
      4'hF,
      4'h8,
      4'h4,
      4'h7,
      4'h1,
      4'h2
  };

  // stimulus
  logic                             rst;
  logic [     NCORES*`GCR_VA_W-1:0] lane_va;
  logic [               NCORES-1:0] lane_virt;
  logic [   NCORES*`GCR_VMID_W-1:0] lane_vmid;
  logic [         NCORES*DOM_W-1:0] lane_domain;
  logic [           `GCR_VPN_W-1:0] fence_vpn;
  logic                             fence_virt;
  logic [          `GCR_VMID_W-1:0] fence_vmid;
  logic [                DOM_W-1:0] fence_domain;
  logic                             entropy_valid;
  logic [                     63:0] entropy_data;
  logic                             rekey_valid;
  logic [                DOM_W-1:0] rekey_domain;
  logic                             switch_ready;

  // outputs of every unit
  logic [   NCORES*`GCR_BANK_W-1:0] lane_bank     [NDUTS];
  logic [NCORES*`GCR_SET_W_MAX-1:0] lane_set      [NDUTS];
  logic [         NCORES*GEN_W-1:0] lane_keygen   [NDUTS];
  logic [          `GCR_BANK_W-1:0] fence_bank    [NDUTS];
  logic [       `GCR_SET_W_MAX-1:0] fence_set     [NDUTS];
  logic                             entropy_ready [NDUTS];
  logic                             rekey_ready   [NDUTS];
  logic                             switch_valid  [NDUTS];
  logic [                DOM_W-1:0] switch_domain [NDUTS];
  logic [             NDOMAINS-1:0] key_valid     [NDUTS];
  logic [       NDOMAINS*GEN_W-1:0] key_gen       [NDUTS];

  for (genvar unit = 0; unit < NDUTS; unit++) begin : g_dut
    gcr_idx #(
        .NCORES  (NCORES),
        .NDOMAINS(NDOMAINS),
        .SET_W   (SETW_MIN + unit)
    ) u_dut (
        .clk            (clk),
        .rst            (rst),
        .lane_va        (lane_va),
        .lane_virt      (lane_virt),
        .lane_vmid      (lane_vmid),
        .lane_domain    (lane_domain),
        .lane_bank      (lane_bank[unit]),
        .lane_set       (lane_set[unit]),
        .lane_keygen    (lane_keygen[unit]),
        .fence_vpn      (fence_vpn),
        .fence_virt     (fence_virt),
        .fence_vmid     (fence_vmid),
        .fence_domain   (fence_domain),
        .fence_bank     (fence_bank[unit]),
        .fence_set      (fence_set[unit]),
        .s_entropy_valid(entropy_valid),
        .s_entropy_ready(entropy_ready[unit]),
        .s_entropy_data (entropy_data),
        .rekey_valid    (rekey_valid),
        .rekey_ready    (rekey_ready[unit]),
        .rekey_domain   (rekey_domain),
        .switch_valid   (switch_valid[unit]),
        .switch_ready   (switch_ready),
        .switch_domain  (switch_domain[unit]),
        .key_valid      (key_valid[unit]),
        .key_gen        (key_gen[unit])
    );
  end

  // reference index: the specification's steps, one loop each
  function automatic logic [10:0] ref_fold(logic [46:0] vpn, logic [13:0] vmid, logic [191:0] key);
    logic [63:0] state;
    logic [63:0] whitening[2];
    logic [63:0] control;
    logic [10:0] fold;
    logic        keep;
    int          pair;
    whitening[0] = key[63:0];
    whitening[1] = key[127:64];
    control = key[191:128];
    state = {3'b0, vmid, vpn};
    for (int round = 0; round < 2; round++) begin
      state = state ^ whitening[round];
      for (int nib = 0; nib < 16; nib++) state[4*nib+:4] = SBOX[state[4*nib+:4]];
      for (int stage = 0; stage < 6; stage++) begin
        pair = 0;
        for (int j = 0; j < 64; j++) begin
          if (j[stage] == 1'b0) begin
            if (control[(11*(6*round+stage)+pair)%64]) begin
              keep = state[j];
              state[j] = state[j+(1<<stage)];
              state[j+(1<<stage)] = keep;
            end
            pair++;
          end
        end
      end
    end
    fold = '0;
    for (int j = 0; j < 64; j++) fold[j%11] ^= state[j];
    return fold;
  endfunction

  // model of the key table and draw
  typedef enum int {
    M_INIT,
    M_IDLE,
    M_DRAW,
    M_SWITCH
  } mstate_t;
  mstate_t             m_state;
  int                  m_word;
  int                  m_domain;
  int                  m_rekey_domain;
  logic    [     63:0] m_words               [       3];
  logic    [KEY_W-1:0] m_key                 [NDOMAINS];
  logic                m_valid               [NDOMAINS];
  logic    [GEN_W-1:0] m_gen                 [NDOMAINS];
  int                  words_total;

  // coverage of the cases the brief asks for
  int                  cov_unkeyed_lane;
  int                  cov_keyed_lane;
  int                  cov_reset_mid_init;
  int                  cov_reset_mid_rekey;
  int                  cov_reset_in_switch;
  int                  cov_switches;
  int                  cov_entropy_stall;
  int                  cov_first_after_reset;
  int                  cov_sv57_vpn;
  logic                rst_last;

  int                  reports;

  task automatic fail(string what);
    errors++;
    if (reports < MAX_REPORTS) begin
      $error("idx env %0d (NCORES %0d NDOMAINS %0d): %s", ENV_ID, NCORES, NDOMAINS, what);
    end
    reports++;
  endtask

  task automatic model_reset();
    m_state = M_INIT;
    m_word = 0;
    m_domain = 0;
    m_rekey_domain = 0;
    for (int d = 0; d < NDOMAINS; d++) begin
      m_key[d]   = '0;
      m_valid[d] = 1'b0;
      m_gen[d]   = '0;
    end
  endtask

  function automatic logic [63:0] rand64();
    logic [63:0] value;
    value = {$urandom, $urandom};
    case ($urandom % 8)
      0: value = '0;
      1: value = '1;
      default: ;
    endcase
    return value;
  endfunction

  function automatic logic [DOM_W-1:0] rand_domain();
    // mostly legal domains, sometimes a tag at or above NDOMAINS
    if ($urandom % 8 == 0) return DOM_W'($urandom);
    return DOM_W'($urandom % NDOMAINS);
  endfunction

  // expected index of one lane
  task automatic check_lane(string name, int lane, logic [46:0] vpn, logic virt, logic [13:0] vmid,
                            logic [DOM_W-1:0] domain, logic [1:0] bank_seen[NDUTS],
                            logic [8:0] set_seen[NDUTS]);
    logic [191:0] key;
    logic [ 10:0] fold;
    logic [  8:0] set_expect;
    key = '0;
    if (domain < NDOMAINS && m_valid[domain]) key = m_key[domain];
    if (domain < NDOMAINS && m_valid[domain]) cov_keyed_lane++;
    else cov_unkeyed_lane++;
    if (vpn[46:38] != 9'd0) cov_sv57_vpn++;
    fold = ref_fold(vpn, virt ? vmid : 14'd0, key);
    for (int unit = 0; unit < NDUTS; unit++) begin
      set_expect = '0;
      for (int b = 0; b < SETW_MIN + unit; b++) set_expect[b] = fold[2+b];
      if (bank_seen[unit] !== fold[1:0] || set_seen[unit] !== set_expect) begin
        fail($sformatf(
             "%s lane %0d set width %0d: bank %0d set %0d, expected bank %0d set %0d (vpn %h vmid %h dom %0d)",
             name,
             lane,
             SETW_MIN + unit,
             bank_seen[unit],
             set_seen[unit],
             fold[1:0],
             set_expect,
             vpn,
             virt ? vmid : 14'd0,
             domain
             ));
      end
    end
  endtask

  task automatic check_outputs();
    logic [1:0] bank_seen[NDUTS];
    logic [8:0] set_seen[NDUTS];
    logic [DOM_W-1:0] domain;
    logic [GEN_W-1:0] gen_expect;
    for (int unit = 0; unit < NDUTS; unit++) begin
      if (entropy_ready[unit] !== (!rst && (m_state == M_INIT || m_state == M_DRAW)))
        fail($sformatf("entropy ready %b in model state %s", entropy_ready[unit], m_state.name()));
      if (rekey_ready[unit] !== (!rst && m_state == M_IDLE))
        fail($sformatf("rekey ready %b in model state %s", rekey_ready[unit], m_state.name()));
      if (switch_valid[unit] !== (!rst && m_state == M_SWITCH))
        fail($sformatf("switch valid %b in model state %s", switch_valid[unit], m_state.name()));
      if (!rst && m_state == M_SWITCH && switch_domain[unit] !== DOM_W'(m_rekey_domain))
        fail($sformatf("switch domain %0d, expected %0d", switch_domain[unit], m_rekey_domain));
      for (int d = 0; d < NDOMAINS; d++) begin
        if (key_valid[unit][d] !== m_valid[d])
          fail($sformatf("key_valid[%0d] %b", d, key_valid[unit][d]));
        if (key_gen[unit][d*GEN_W+:GEN_W] !== m_gen[d])
          fail($sformatf(
               "key_gen[%0d] %0d, expected %0d", d, key_gen[unit][d*GEN_W+:GEN_W], m_gen[d]));
      end
    end
    for (int lane = 0; lane < NCORES; lane++) begin
      domain = lane_domain[lane*DOM_W+:DOM_W];
      for (int unit = 0; unit < NDUTS; unit++) begin
        bank_seen[unit] = lane_bank[unit][lane*2+:2];
        set_seen[unit]  = lane_set[unit][lane*9+:9];
      end
      check_lane("core", lane, lane_va[lane*64+12+:47], lane_virt[lane], lane_vmid[lane*14+:14],
                 domain, bank_seen, set_seen);
      gen_expect = (domain < NDOMAINS) ? m_gen[domain] : '0;
      for (int unit = 0; unit < NDUTS; unit++) begin
        if (lane_keygen[unit][lane*GEN_W+:GEN_W] !== gen_expect)
          fail($sformatf(
               "lane %0d keygen %0d, expected %0d",
               lane,
               lane_keygen[unit][lane*GEN_W+:GEN_W],
               gen_expect
               ));
      end
    end
    for (int unit = 0; unit < NDUTS; unit++) begin
      bank_seen[unit] = fence_bank[unit];
      set_seen[unit]  = fence_set[unit];
    end
    check_lane("fence", 0, fence_vpn, fence_virt, fence_vmid, fence_domain, bank_seen, set_seen);
  endtask

  // one clock cycle: drive at the falling edge, check, then advance the model
  logic entropy_hold;
  logic rekey_hold;
  int   entropy_rate;

  task automatic step(logic reset);
    logic entropy_fire;
    logic rekey_fire;
    logic switch_fire;
    @(negedge clk);
    rst = reset;
    if (!entropy_hold) begin
      entropy_valid = ($urandom % 100) < entropy_rate;
      entropy_data  = rand64();
    end
    if (!rekey_hold) begin
      rekey_valid  = ($urandom % 6) == 0;
      rekey_domain = DOM_W'($urandom % NDOMAINS);
    end
    switch_ready = $urandom % 2;
    for (int lane = 0; lane < NCORES; lane++) begin
      lane_va[lane*64+:64] = rand64();
      lane_virt[lane] = $urandom % 2;
      lane_vmid[lane*14+:14] = 14'($urandom);
      lane_domain[lane*DOM_W+:DOM_W] = rand_domain();
    end
    fence_vpn = 47'(rand64());
    fence_virt = $urandom % 2;
    fence_vmid = 14'($urandom);
    fence_domain = rand_domain();
    #1;
    if (rst_last && !rst) cov_first_after_reset++;
    check_outputs();

    entropy_fire = !rst && entropy_valid && (m_state == M_INIT || m_state == M_DRAW);
    rekey_fire   = !rst && rekey_valid && m_state == M_IDLE;
    switch_fire  = !rst && switch_ready && m_state == M_SWITCH;
    if (!rst && !entropy_valid && (m_state == M_INIT || m_state == M_DRAW)) cov_entropy_stall++;
    entropy_hold = !rst && entropy_valid && !entropy_fire;
    rekey_hold = !rst && rekey_valid && !rekey_fire;
    rst_last = rst;

    if (rst) begin
      if (m_state == M_INIT && m_word + m_domain > 0) cov_reset_mid_init++;
      if (m_state == M_DRAW) cov_reset_mid_rekey++;
      if (m_state == M_SWITCH) cov_reset_in_switch++;
      model_reset();
    end else begin
      if (entropy_fire) begin
        m_words[m_word] = entropy_data;
        words_total++;
        if (m_word == 2) begin
          m_word = 0;
          if (m_state == M_INIT) begin
            m_key[m_domain]   = {m_words[2], m_words[1], m_words[0]};
            m_valid[m_domain] = 1'b1;
            m_domain++;
            if (m_domain == NDOMAINS) m_state = M_IDLE;
          end else begin
            m_state = M_SWITCH;
          end
        end else begin
          m_word++;
        end
      end
      if (rekey_fire) begin
        m_state = M_DRAW;
        m_rekey_domain = rekey_domain;
      end
      if (switch_fire) begin
        m_key[m_rekey_domain]   = {m_words[2], m_words[1], m_words[0]};
        m_valid[m_rekey_domain] = 1'b1;
        m_gen[m_rekey_domain]++;
        m_state = M_IDLE;
        cov_switches++;
      end
    end
  endtask

  task automatic run_until_idle(int limit);
    int n;
    n = 0;
    while (m_state != M_IDLE && n < limit) begin
      step(1'b0);
      n++;
    end
    if (m_state != M_IDLE) fail("key draw did not finish");
  endtask

  initial begin
    int cut;
    void'($urandom(seed * 1000 + ENV_ID));
    done = 1'b0;
    errors = 0;
    reports = 0;
    entropy_hold = 1'b0;
    rekey_hold = 1'b0;
    rst_last = 1'b0;
    entropy_rate = 60;
    words_total = 0;
    {cov_unkeyed_lane, cov_keyed_lane, cov_reset_mid_init, cov_reset_mid_rekey} = '0;
    {cov_reset_in_switch, cov_switches, cov_entropy_stall, cov_first_after_reset} = '0;
    cov_sv57_vpn = 0;
    rst = 1'b1;
    entropy_valid = 1'b0;
    rekey_valid = 1'b0;
    model_reset();

    // reset with entropy offered, which must not be taken
    for (int i = 0; i < 3; i++) step(1'b1);

    // two resets in the middle of the first draw, one of them inside a domain's words
    for (int attempt = 0; attempt < 2; attempt++) begin
      cut = 1 + $urandom % (3 * NDOMAINS - 1);
      if (attempt == 1 && cut % 3 == 0) cut++;
      words_total = 0;
      while (words_total < cut) step(1'b0);
      for (int i = 0; i < 1 + attempt; i++) step(1'b1);
    end

    // full draw with stalls, then rekeys with slow entropy
    run_until_idle(50 * NDOMAINS);
    entropy_rate = 30;
    for (int i = 0; i < 600; i++) step(1'b0);

    // reset during a rekey draw, then during a pending switch
    while (m_state != M_DRAW) step(1'b0);
    step(1'b1);
    run_until_idle(50 * NDOMAINS);
    for (int i = 0; i < 200 && m_state != M_SWITCH; i++) step(1'b0);
    while (m_state != M_SWITCH) step(1'b0);
    step(1'b1);
    step(1'b1);
    entropy_rate = 90;
    run_until_idle(50 * NDOMAINS);
    for (int i = 0; i < 300; i++) step(1'b0);

    if (cov_unkeyed_lane == 0 || cov_keyed_lane == 0 || cov_reset_mid_init < 2 || cov_reset_mid_rekey == 0 ||
        cov_reset_in_switch == 0 || cov_switches < 10 || cov_entropy_stall == 0 || cov_first_after_reset < 4 ||
        cov_sv57_vpn == 0)
      fail($sformatf(
           "case not reached: unkeyed %0d keyed %0d mid-init resets %0d mid-rekey %0d in-switch %0d switches %0d stalls %0d after-reset %0d page numbers above bit 37 %0d",
           cov_unkeyed_lane,
           cov_keyed_lane,
           cov_reset_mid_init,
           cov_reset_mid_rekey,
           cov_reset_in_switch,
           cov_switches,
           cov_entropy_stall,
           cov_first_after_reset,
           cov_sv57_vpn
           ));
    $display(
        "idx env %0d NCORES %0d NDOMAINS %0d: %0d switches, %0d unkeyed and %0d keyed lane checks, %0d errors",
        ENV_ID, NCORES, NDOMAINS, cov_switches, cov_unkeyed_lane, cov_keyed_lane, errors);
    done = 1'b1;
  end

endmodule

module tb_idx;

  localparam int NENVS = 9;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  int unsigned seed;
  logic [NENVS-1:0] done;
  int errors[NENVS];
  int cycles;

  always #5 clk = ~clk;

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
  end

  idx_env #(
      .NCORES  (2),
      .NDOMAINS(2),
      .ENV_ID  (0)
  ) u_env0 (
      .clk(clk),
      .seed(seed),
      .done(done[0]),
      .errors(errors[0])
  );
  idx_env #(
      .NCORES  (2),
      .NDOMAINS(5),
      .ENV_ID  (1)
  ) u_env1 (
      .clk(clk),
      .seed(seed),
      .done(done[1]),
      .errors(errors[1])
  );
  idx_env #(
      .NCORES  (2),
      .NDOMAINS(16),
      .ENV_ID  (2)
  ) u_env2 (
      .clk(clk),
      .seed(seed),
      .done(done[2]),
      .errors(errors[2])
  );
  idx_env #(
      .NCORES  (8),
      .NDOMAINS(2),
      .ENV_ID  (3)
  ) u_env3 (
      .clk(clk),
      .seed(seed),
      .done(done[3]),
      .errors(errors[3])
  );
  idx_env #(
      .NCORES  (8),
      .NDOMAINS(5),
      .ENV_ID  (4)
  ) u_env4 (
      .clk(clk),
      .seed(seed),
      .done(done[4]),
      .errors(errors[4])
  );
  idx_env #(
      .NCORES  (8),
      .NDOMAINS(16),
      .ENV_ID  (5)
  ) u_env5 (
      .clk(clk),
      .seed(seed),
      .done(done[5]),
      .errors(errors[5])
  );
  idx_env #(
      .NCORES  (16),
      .NDOMAINS(2),
      .ENV_ID  (6)
  ) u_env6 (
      .clk(clk),
      .seed(seed),
      .done(done[6]),
      .errors(errors[6])
  );
  idx_env #(
      .NCORES  (16),
      .NDOMAINS(5),
      .ENV_ID  (7)
  ) u_env7 (
      .clk(clk),
      .seed(seed),
      .done(done[7]),
      .errors(errors[7])
  );
  idx_env #(
      .NCORES  (16),
      .NDOMAINS(16),
      .ENV_ID  (8)
  ) u_env8 (
      .clk(clk),
      .seed(seed),
      .done(done[8]),
      .errors(errors[8])
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  initial begin
    int total;
    cycles = 0;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", total);
    $finish;
  end

endmodule
