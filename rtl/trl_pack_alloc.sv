// Packer allocation (stage S5, phases 1..6): guarantee, remainder quanta, closed-form water-fill
// level, and the partial round by fair-share deficit D and rotating start s (both triplicated, as
// is every register from phase 4 on that steers their update).
module trl_pack_alloc
  import trl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input tmr_rst_t rst_tmr_ni,  // one per TMR copy
    input logic [CYCLES_PER_XING-1:0] ph_i,  // ph_i[k]: locked and phase k
    input logic update_next_i,  // D and s update next cycle: phase 6 of a valid crossing
    input logic phase_live_i,  // phase in 0..9 now, not forced
    input pkt_desc_t [NUM_MODULES-1:0] desc_i,  // live descriptors on phase 1
    input logic valid_i,  // frame of a valid crossing (read by the bound checker)
    input logic resync_i,  // RESYNC on this crossing
    output logic [NUM_MODULES-1:0] overloaded_o,  // L > G, from phase 2
    output logic [NUM_MODULES-1:0][COUNT_BITS-1:0] want_o,  // x, from phase 2
    output logic [NUM_MODULES-1:0][COUNT_BITS-1:0] grant_o,  // g, from phase 6
    output logic mismatch_o
);
  // Schedule: the register stage loaded at the end of each phase.
  localparam int unsigned PH_GROUP = 1;  // overload, want, group sums
  localparam int unsigned PH_TOTAL = 2;  // remainder R, fill sums S(l)
  localparam int unsigned PH_QUANTA = 3;  // q = floor(R / 6)
  localparam int unsigned PH_LEVEL = 4;  // full-round level, spare p, wanting set P, order
  localparam int unsigned PH_PARTIAL = 5;  // partial round, grants, share p S / |P|

  localparam int unsigned GROUP_SIZE = 4;  // operands per adder tree in the first stage
  localparam int unsigned NUM_GROUPS = (NUM_MODULES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned MAX_WANT = NUM_LATENTS - KEEP_MIN;  // largest x
  localparam int unsigned SUM_BITS = $clog2(LINK_BITS + 1);
  localparam int unsigned FILL_BITS = $clog2(NUM_MODULES * MAX_WANT + 1);
  localparam int unsigned QUANTA_BITS = $clog2(LINK_BITS / LATENT_BITS + 1);
  localparam int unsigned CMP_BITS = (FILL_BITS > QUANTA_BITS) ? FILL_BITS : QUANTA_BITS;
  localparam int unsigned ORDER_BITS = $clog2(NUM_LATENTS + 1);  // popcount of up to 12 modules
  localparam int unsigned NUM_PAIRS = NUM_MODULES * (NUM_MODULES - 1) / 2;  // j < m
  localparam logic [LEN_BITS-1:0] GUARANTEE = LEN_BITS'(GUARANTEE_BITS);
  localparam logic [LEN_BITS-1:0] USED_OVERLOADED = LEN_BITS'(BASE_PKT_BITS + LATENT_BITS * KEEP_MIN);

  // Deficit unit S = lcm(1..N), so every share p S / |P| of the partial round is an integer;
  // a share is below S. |D| <= (N - 1) S / 2 (Packer, step 5); the range N S is over twice that,
  // and saturation is only a guard.
  function automatic int unsigned lcm_upto(input int unsigned n);
    int unsigned l;
    l = 1;
    for (int unsigned k = 2; k <= n; k++) begin
      int unsigned a;
      int unsigned b;
      a = l;
      b = k;
      while (b != 0) begin  // gcd(l, k)
        int unsigned r;
        r = a % b;
        a = b;
        b = r;
      end
      l = l / a * k;
    end
    return l;
  endfunction

  localparam int unsigned DEFICIT_UNIT = lcm_upto(NUM_MODULES);  // 27720, 12, 6
  localparam int unsigned SHARE_BITS = $clog2(DEFICIT_UNIT);
  localparam int unsigned DEFICIT_BITS = $clog2(NUM_MODULES * DEFICIT_UNIT) + 1;  // 20, 7, 6

  typedef logic signed [DEFICIT_BITS-1:0] deficit_t;
  typedef logic [NUM_MODULES:0][NUM_MODULES-1:0][SHARE_BITS-1:0] share_table_t;  // [|P|][p]

  localparam deficit_t DEFICIT_MAX = {1'b0, {(DEFICIT_BITS - 1) {1'b1}}};
  localparam deficit_t DEFICIT_MIN = {1'b1, {(DEFICIT_BITS - 1) {1'b0}}};
  localparam logic signed [DEFICIT_BITS:0] DEFICIT_SUM_MAX = {2'b00, {(DEFICIT_BITS - 1) {1'b1}}};
  localparam logic signed [DEFICIT_BITS:0] DEFICIT_SUM_MIN = {2'b11, {(DEFICIT_BITS - 1) {1'b0}}};

  function automatic share_table_t share_table();
    share_table_t t;
    t = '0;
    for (int unsigned k = 1; k <= NUM_MODULES; k++) begin
      for (int unsigned p = 0; p < k; p++) begin
        t[k][p] = SHARE_BITS'(p * DEFICIT_UNIT / k);
      end
    end
    return t;
  endfunction

  localparam share_table_t SHARE = share_table();

  // Constant divisor: floor(R / 6) = (R * 683) >> 12, exact for every R up to C (checked below).
  localparam int unsigned DIV6_MUL = 683;
  localparam int unsigned DIV6_SHIFT = 12;
  localparam int unsigned PRODUCT_BITS = SUM_BITS + $clog2(DIV6_MUL + 1);

  function automatic bit div6_exact();
    for (int unsigned r = 0; r <= LINK_BITS; r++) begin
      if ((r * DIV6_MUL) >> DIV6_SHIFT != r / LATENT_BITS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  if (!div6_exact()) begin : g_div6_range
    $error("trl_pack_alloc: (R * %0d) >> %0d is not floor(R / 6) up to C", DIV6_MUL, DIV6_SHIFT);
  end
  if (KEEP_MIN >= NUM_LATENTS || NUM_MODULES > NUM_LATENTS) begin : g_build_range
    $error("trl_pack_alloc: build outside the allocation's range");
  end

  // ---------------------------------------------------------------- phase 1: overload, group sums
  logic [NUM_MODULES-1:0]                                ovl_d;
  logic [NUM_MODULES-1:0][COUNT_BITS-1:0]                want_d;
  logic [NUM_MODULES-1:0][  LEN_BITS-1:0]                used_d;
  logic [ NUM_GROUPS-1:0][  SUM_BITS-1:0]                used_grp_d;
  logic [ NUM_GROUPS-1:0][    MAX_WANT:1][FILL_BITS-1:0] fill_grp_d;  // per level l
  logic [NUM_MODULES-1:0]                                ovl_q;
  logic [NUM_MODULES-1:0][COUNT_BITS-1:0]                want_q;
  logic [ NUM_GROUPS-1:0][  SUM_BITS-1:0]                used_grp_q;
  logic [ NUM_GROUPS-1:0][    MAX_WANT:1][FILL_BITS-1:0] fill_grp_q;

  always_comb begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      ovl_d[m]  = desc_i[m].len > GUARANTEE;
      // an overloaded module keeps K latents inside its guarantee and wants the rest
      used_d[m] = ovl_d[m] ? USED_OVERLOADED : desc_i[m].len;
      want_d[m] = ovl_d[m] ? desc_i[m].count - COUNT_BITS'(KEEP_MIN) : '0;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      used_grp_d[g] = '0;
      for (int l = 1; l <= MAX_WANT; l++) begin
        fill_grp_d[g][l] = '0;
      end
      for (int i = 0; i < GROUP_SIZE; i++) begin
        if (g * GROUP_SIZE + i < NUM_MODULES) begin
          used_grp_d[g] = used_grp_d[g] + SUM_BITS'(used_d[g*GROUP_SIZE+i]);
          for (int l = 1; l <= MAX_WANT; l++) begin
            // min(x_m, l)
            fill_grp_d[g][l] = fill_grp_d[g][l] + ((want_d[g*GROUP_SIZE+i] < COUNT_BITS'(l)) ?
                FILL_BITS'(want_d[g*GROUP_SIZE+i]) : FILL_BITS'(l));
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ph_i[PH_GROUP]) begin
      ovl_q      <= ovl_d;
      want_q     <= want_d;
      used_grp_q <= used_grp_d;
      fill_grp_q <= fill_grp_d;
    end
  end

  // ---------------------------------------------------------------- phase 2: R and S(l)
  logic [SUM_BITS-1:0]                remainder_d;
  logic [SUM_BITS-1:0]                remainder_q;
  logic [  MAX_WANT:1][FILL_BITS-1:0] fill_d;
  logic [  MAX_WANT:1][FILL_BITS-1:0] fill_q;

  always_comb begin
    logic [SUM_BITS-1:0] used_total;
    used_total = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      used_total = used_total + used_grp_q[g];
    end
    remainder_d = SUM_BITS'(LINK_BITS) - used_total;  // >= 0: every used_m <= G
    for (int l = 1; l <= MAX_WANT; l++) begin
      fill_d[l] = '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        fill_d[l] = fill_d[l] + fill_grp_q[g][l];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ph_i[PH_TOTAL]) begin
      remainder_q <= remainder_d;
      fill_q      <= fill_d;
    end
  end

  // ---------------------------------------------------------------- phase 3: quanta
  logic [PRODUCT_BITS-1:0] product;
  logic [ QUANTA_BITS-1:0] quanta_q;

  assign product = PRODUCT_BITS'(remainder_q) * PRODUCT_BITS'(DIV6_MUL);  // constant shift-add

  always_ff @(posedge clk_i) begin
    if (ph_i[PH_QUANTA]) begin
      quanta_q <= QUANTA_BITS'(product >> DIV6_SHIFT);
    end
  end

  // ---------------------------------------------------------------- phase 4: level, P, order
  // Full rounds: the largest l with S(l) <= q; S is monotone, so S(l) <= q is a thermometer.
  logic                                            start_mismatch;
  logic                                            deficit_mismatch;
  logic     [MODULE_IDX_BITS-1:0]                  start_q;  // s, voted
  deficit_t [    NUM_MODULES-1:0]                  deficit_q;  // D, voted
  logic     [MODULE_IDX_BITS-1:0]                  start_eff;
  logic     [MODULE_IDX_BITS-1:0]                  start_d;
  deficit_t [    NUM_MODULES-1:0]                  deficit_d;
  deficit_t [    NUM_MODULES-1:0]                  deficit_load;
  logic     [    NUM_MODULES-1:0]                  deficit_en;
  logic                                            start_en;

  logic     [    NUM_MODULES-1:0]                  wanting_d;  // P: x_m > l
  logic     [    NUM_MODULES-1:0][ COUNT_BITS-1:0] full_grant_d;
  logic     [    QUANTA_BITS-1:0]                  spare_d;  // p = q - S(l)
  logic     [    NUM_MODULES-1:0][NUM_MODULES-1:0] served_before_d;  // [m][j]: j first
  logic     [      NUM_PAIRS-1:0]                  pair_order_d;  // served_before_d, j < m
  logic     [    NUM_MODULES-1:0]                  wanting_q;
  logic     [    NUM_MODULES-1:0][ COUNT_BITS-1:0] full_grant_q;
  logic     [    QUANTA_BITS-1:0]                  spare_q;
  logic     [      NUM_PAIRS-1:0]                  pair_order_q;
  logic     [    NUM_MODULES-1:0][NUM_MODULES-1:0] served_before_q;
  logic                                            wanting_mismatch;
  logic                                            spare_mismatch;
  logic                                            order_mismatch;

  // RESYNC restarts the rotation before this crossing is allocated and keeps the deficits, so
  // no module's debt is forgiven. The state holds from the update on phase 6 to the next one, so
  // phases 4 and 6 read the same voted values.
  assign start_eff = resync_i ? '0 : start_q;

  always_comb begin
    logic [    MAX_WANT:0] fits;
    logic [COUNT_BITS-1:0] level;
    logic [ FILL_BITS-1:0] fill_at_level;
    fits[0] = 1'b1;
    for (int l = 1; l <= MAX_WANT; l++) begin
      fits[l] = CMP_BITS'(fill_q[l]) <= CMP_BITS'(quanta_q);
    end
    level = '0;
    fill_at_level = '0;
    for (int l = 1; l <= MAX_WANT; l++) begin
      if (fits[l] && (l == MAX_WANT || !fits[l+1])) begin
        level = COUNT_BITS'(l);
        fill_at_level = fill_q[l];
      end
    end
    spare_d = quanta_q - QUANTA_BITS'(fill_at_level);
    for (int m = 0; m < NUM_MODULES; m++) begin
      wanting_d[m] = want_q[m] > level;
      full_grant_d[m] = wanting_d[m] ? level : want_q[m];
    end

    // Partial-round order: larger deficit first, then rotated from s (j < m: j first in rotated
    // order unless j < s <= m). A strict total order, so each pair is compared once.
    for (int m = 0; m < NUM_MODULES; m++) begin
      served_before_d[m][m] = 1'b0;
      for (int j = 0; j < m; j++) begin
        logic rotated_first;
        rotated_first = !(start_eff > MODULE_IDX_BITS'(j) && start_eff <= MODULE_IDX_BITS'(m));
        served_before_d[m][j] = (deficit_q[j] > deficit_q[m]) ||
            (deficit_q[j] == deficit_q[m] && rotated_first);
        served_before_d[j][m] = !served_before_d[m][j];
        pair_order_d[m*(m-1)/2+j] = served_before_d[m][j];
      end
    end
  end

  // P, p and the order steer the D update: triplicated, or one upset would leave the deficits'
  // sum off zero for good. The order is antisymmetric, so only the pairs j < m are stored.
  trl_tmr_reg #(
      .WIDTH(NUM_MODULES)
  ) u_wanting (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (ph_i[PH_LEVEL]),
      .d_i       (wanting_d),
      .q_o       (wanting_q),
      .mismatch_o(wanting_mismatch)
  );

  trl_tmr_reg #(
      .WIDTH(QUANTA_BITS)
  ) u_spare (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (ph_i[PH_LEVEL]),
      .d_i       (spare_d),
      .q_o       (spare_q),
      .mismatch_o(spare_mismatch)
  );

  trl_tmr_reg #(
      .WIDTH(NUM_PAIRS)
  ) u_order (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (ph_i[PH_LEVEL]),
      .d_i       (pair_order_d),
      .q_o       (pair_order_q),
      .mismatch_o(order_mismatch)
  );

  always_comb begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      served_before_q[m][m] = 1'b0;
      for (int j = 0; j < m; j++) begin
        served_before_q[m][j] = pair_order_q[m*(m-1)/2+j];
        served_before_q[j][m] = !pair_order_q[m*(m-1)/2+j];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ph_i[PH_LEVEL]) begin
      full_grant_q <= full_grant_d;
    end
  end

  // ---------------------------------------------------------------- phase 5: partial round
  logic [NUM_MODULES-1:0]                 win;
  logic [ ORDER_BITS-1:0]                 wanting_count;  // |P|
  logic [ SHARE_BITS-1:0]                 share;  // p S / |P|
  logic [NUM_MODULES-1:0][COUNT_BITS-1:0] grant_q;
  logic [NUM_MODULES-1:0]                 win_q;
  logic [ SHARE_BITS-1:0]                 share_q;
  logic                                   win_mismatch;
  logic                                   share_mismatch;

  always_comb begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      logic [NUM_LATENTS-1:0] ahead;
      ahead  = NUM_LATENTS'(served_before_q[m] & wanting_q);
      // the first p modules of P in order win one quantum; p < |P|
      win[m] = wanting_q[m] && QUANTA_BITS'(popcount12(ahead)) < spare_q;
    end
    wanting_count = ORDER_BITS'(popcount12(NUM_LATENTS'(wanting_q)));
    share = '0;
    for (int k = 1; k <= NUM_MODULES; k++) begin
      for (int p = 0; p < k; p++) begin
        if (wanting_count == ORDER_BITS'(k) && spare_q == QUANTA_BITS'(p)) begin
          share = SHARE[k][p];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ph_i[PH_PARTIAL]) begin
      for (int m = 0; m < NUM_MODULES; m++) begin
        grant_q[m] <= full_grant_q[m] + COUNT_BITS'(win[m]);
      end
    end
  end

  // The winners and the share steer the D update as P and p do.
  trl_tmr_reg #(
      .WIDTH(NUM_MODULES)
  ) u_win (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (ph_i[PH_PARTIAL]),
      .d_i       (win),
      .q_o       (win_q),
      .mismatch_o(win_mismatch)
  );

  trl_tmr_reg #(
      .WIDTH(SHARE_BITS)
  ) u_share (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (ph_i[PH_PARTIAL]),
      .d_i       (share),
      .q_o       (share_q),
      .mismatch_o(share_mismatch)
  );

  // ---------------------------------------------------------------- phase 6: D and s update
  // Every module of P earns the share, a winner pays S; outside P D holds. Sum of D stays 0.
  // One adder per module: the winner's step share - S comes from the share register alone.
  logic signed [DEFICIT_BITS:0] share_step;
  logic signed [DEFICIT_BITS:0] share_less_unit;

  assign share_step      = (DEFICIT_BITS + 1)'(share_q);
  assign share_less_unit = share_step - (DEFICIT_BITS + 1)'(DEFICIT_UNIT);

  always_comb begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      logic signed [DEFICIT_BITS:0] step;
      logic signed [DEFICIT_BITS:0] sum;
      step = !wanting_q[m] ? '0 : win_q[m] ? share_less_unit : share_step;  // a winner is in P
      sum  = {deficit_q[m][DEFICIT_BITS-1], deficit_q[m]} + step;
      if (sum > DEFICIT_SUM_MAX) begin
        deficit_d[m] = DEFICIT_MAX;
      end else if (sum < DEFICIT_SUM_MIN) begin
        deficit_d[m] = DEFICIT_MIN;
      end else begin
        deficit_d[m] = deficit_t'(sum);
      end
    end
    start_d = (start_eff >= MODULE_IDX_BITS'(NUM_MODULES - 1)) ? '0 : start_eff + 1'b1;
  end

  // Update enable on phase 6 of a valid crossing (training crossings advance it too). Each D_m and
  // s registers its own copy, loaded with the next cycle's, so the enable fans out inside one
  // module's deficit; triplicated like the state it loads. A forced value is not known a cycle
  // early: phase_live_i keeps it from updating on F, as the decode did.
  logic [NUM_MODULES:0] update_q;  // [NUM_MODULES]: s
  logic [NUM_MODULES:0] update_mismatch;

  for (genvar m = 0; m <= NUM_MODULES; m++) begin : g_update
    trl_tmr_reg #(
        .WIDTH(1)
    ) u_update (
        .clk_i     (clk_i),
        .rst_ni    (rst_tmr_ni),
        .en_i      (1'b1),
        .d_i       (update_next_i),
        .q_o       (update_q[m]),
        .mismatch_o(update_mismatch[m])
    );
  end

  assign deficit_en = update_q[NUM_MODULES-1:0] & {NUM_MODULES{phase_live_i}};
  assign start_en   = update_q[NUM_MODULES] && phase_live_i;

  // The enable per module is a select here: the register loads every cycle.
  always_comb begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      deficit_load[m] = deficit_en[m] ? deficit_d[m] : deficit_q[m];
    end
  end

  trl_tmr_reg #(
      .WIDTH(MODULE_IDX_BITS)
  ) u_start (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (start_en),
      .d_i       (start_d),
      .q_o       (start_q),
      .mismatch_o(start_mismatch)
  );

  trl_tmr_reg #(
      .WIDTH(NUM_MODULES * DEFICIT_BITS)
  ) u_deficit (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (deficit_load),
      .q_o       (deficit_q),
      .mismatch_o(deficit_mismatch)
  );

  assign mismatch_o = |{start_mismatch, deficit_mismatch, update_mismatch, wanting_mismatch,
                        spare_mismatch, order_mismatch, win_mismatch, share_mismatch};

  assign overloaded_o = ovl_q;
  assign want_o = want_q;
  assign grant_o = grant_q;
endmodule
