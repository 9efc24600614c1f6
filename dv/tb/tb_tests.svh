// Top-level tests. Registers through the I2C pins or the register-bus backdoor (on_i2c), context
// and module-state backdoors (Test access); every lane frame against the model; a RESULT line.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam logic [NUM_MODULES-1:0] ALL_MODULES = '1;

task automatic start(input int profile, input int max_threshold, input int code = FC_IDLE);
  /*verilator no_inline_task*/
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  bring_up();
`ifndef TB_TOP_NETLIST  // the netlist keeps the post-reset banks (zero) and module state
  load_contexts(profile, max_threshold);
`endif
  lock(code);
endtask

function automatic logic [NUM_MODULES-1:0] random_mask(input int percent);
  logic [NUM_MODULES-1:0] mask;
  for (int m = 0; m < NUM_MODULES; m++) mask[m] = lcg_range(rng, 0, 99) < percent;
  return mask;
endfunction

// One random configuration write at (at_xing, random phase), as the config test draws them.
function automatic void random_config_write(input int at_xing);
  int          pick;
  int          m;
  int unsigned data;
  reg_op       op;
  pick = lcg_range(rng, 0, 99);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  data = (lcg_range(rng, 0, 3) == 0) ? lcg_next(rng) : 0;  // reserved bits, ignored on write
  if (pick < 50) begin
    data = (data & 32'hFC00_FC00) | 32'(lcg_range(rng, 0, 31)) |
        (32'(lcg_range(rng, 256, 1023)) << 16);
    op = reg_at(at_xing, lcg_range(rng, 0, 9), 1, REG_CAL + 256 * m + 4 * lcg_range(rng, 0, 47),
                data, 0);
  end else if (pick < 65) begin
    op = reg_at(
        at_xing,
        lcg_range(
            rng, 0, 9
        ),
        1,
        REG_SHIFT_IN + 4 * m,
        (data & 32'hFFFF_FFF0) | 32'(lcg_range(
            rng, 0, 3
        )),
        0
    );
  end else if (pick < 75) begin
    op = reg_at(
        at_xing,
        lcg_range(
            rng, 0, 9
        ),
        1,
        REG_TEST_PATTERN + 4 * lcg_range(
            rng, 0, 15
        ),
        lcg_next(
            rng
        ),
        0
    );
  end else if (pick < 85) begin
    op = reg_at(at_xing, lcg_range(rng, 0, 9), 1, REG_CTRL,
                (data & ~32'h1) | 32'(lcg_range(rng, 0, 1)), 0);
  end else if (pick < 90) begin
    if (((st_quar >> m) & 1) == 0) begin
      op = reg_at(
          at_xing,
          lcg_range(
              rng, 0, 9
          ),
          1,
          REG_ALIGN_DELAY + 4 * m,
          lcg_range(
              rng, 0, 15
          ),
          ERR_ALIGN_ACTIVE
      );
    end
  end else begin
    pick = lcg_range(rng, 0, 3);
    op = reg_at(
        at_xing,
        lcg_range(
            rng, 0, 9
        ),
        0,
        (pick == 0) ? REG_CAL + 256 * m + 4 * lcg_range(
            rng, 0, 47
        ) : (pick == 1) ? REG_SHIFT_IN + 4 * m : (pick == 2) ? REG_TEST_PATTERN + 4 * lcg_range(
            rng, 0, 15
        ) : REG_CTRL,
        0,
        0
    );
  end
endfunction

// ---------------------------------------------------------------- smoke
`ifdef TB_TOP_NETLIST
// Netlist build: module 0 loaded through the pins and released by its commit (no backdoor).
// Staging is zero after STAGE, so a sparse image: w1[tap 0][filter 0] = 1, w2[latent 0][input 0]
// = 1, bias of latent 1 = 100, SHIFT_L2 = 2; latent 0 follows cell 0 (out1[0] = its activation),
// latent 1 is 25. 53 bytes on the pins; ORBIT_LEN 24 so the SWAP comes soon after the check.
task automatic netlist_ctx_load(input int m);
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned first_words[$];
  int sw;
  int sw_m;
  int from;
  reg_path = PATH_I2C;
  mod_state_by_model = 1;
  foreach (img[w]) img[w] = 0;
  img[0] = 1;  // row 0 word 0, slot 0: tap 0 of filter 0
  img[1] = 1;  // row 0 word 1, slot 0: lane 0 at row 0, MAC 0 = latent 0, input 0
  img[CTX_WORDS*2+CTX_WORDS-1] = 100 << 16;  // parameter word 2: bias[4] 0, bias[5] 100
  img[CTX_WORDS*8+CTX_WORDS-1] = 2 << 4;  // parameter word 8: SHIFT_L1 0, SHIFT_L2 2
  from = xing;
  reg_write(REG_ORBIT_LEN, 24, 0);
  reg_write(REG_CTX_CMD, ctx_word(CTX_OP_STAGE, m), 0);
  first_words.push_back(img[0]);
  first_words.push_back(img[1]);
  reg_write_block(REG_STAGE_WIN, first_words, 0);
  reg_write(REG_STAGE_WIN + 4 * (CTX_WORDS * 2 + CTX_WORDS - 1), img[CTX_WORDS*2+CTX_WORDS-1], 0);
  reg_write(REG_STAGE_WIN + 4 * (CTX_WORDS * 8 + CTX_WORDS - 1), img[CTX_WORDS*8+CTX_WORDS-1], 0);
  reg_write(REG_STAGE_CRC, trl_model_image_crc(img), 0);
  reg_write(REG_CTX_CMD, ctx_word(CTX_OP_COMMIT, m), 0);
  for (int k = 0; k < 100; k++) begin  // check, ARMED, the next BC = 0 of a 24-crossing orbit
    sw = trl_model_last_swap(sw_m);
    if (sw_m == m) break;
    run_xings(1);
  end
  $display("FIGURE netlist ctx load: module %0d, %0d writes placed from the pins, %0d bytes, SWAP at aligned crossing %0d (model), crossings %0d..%0d",
           m, n_i2c_placed, u_i2c_ctrl.n_bytes, sw, from, xing);
  if (sw_m != m) fail($sformatf("the model did not swap module %0d in (last swap: module %0d)", m, sw_m));
endtask
`endif

task automatic test_smoke();
  /*verilator no_inline_task*/
  tr_mode[0] = TR_SHOWER;
  run_xings(2);
`ifdef TB_TOP_NETLIST
  netlist_ctx_load(0);
`else
  set_state(ALL_MODULES & ~1, '0);
`endif
  run_xings(200);
`ifdef TB_TOP_NETLIST
  $display("FIGURE netlist smoke: %0d frames compared with latents in the model's packets", n_latent_frames);
  if (n_latent_frames == 0) fail("no frame with latents compared: module 0 was not released");
`endif
endtask

// ---------------------------------------------------------------- random traffic
task automatic test_random();
  /*verilator no_inline_task*/
  logic [NUM_MODULES-1:0] q;
  logic [NUM_MODULES-1:0] s;
  int m;
  reg_write(REG_TRAIN_LEN, lcg_range(rng, 0, 6), 0);
  reg_write(REG_ORBIT_LEN, lcg_range(rng, 20, 3564), 0);
  reg_write(REG_BCR_VALUE, lcg_range(rng, 0, 19), 0);
  reg_write(REG_CTRL, lcg_range(rng, 0, 1), 0);
  for (int i = 0; i < NUM_MODULES; i++) begin
    set_align(i, lcg_range(rng, 0, 15));
    reg_write(REG_SHIFT_IN + 4 * i, lcg_range(rng, 0, 2), 0);
  end
  for (int i = 0; i < 8; i++) random_config_write(-1);
  set_traffic(TR_MIX, 0.4, 0.02);
  set_fc_rates(0.03, 0.05, 0.01, 0.01);
  fc_p_link_reset = 0.1;
  set_state(random_mask(20), random_mask(30));
  for (int i = 0; i < run_len; i++) begin
    if (sched_quar.size() == 0 && lcg_range(rng, 0, 59) == 0) begin
      q = st_quar;
      s = st_sel;
      m = lcg_range(rng, 0, NUM_MODULES - 1);
      if (lcg_range(rng, 0, 1) == 0) q ^= NUM_MODULES'(1) << m;
      else s ^= NUM_MODULES'(1) << m;
      sched_quar[xing+1] = q;
      sched_sel[xing+1]  = s;
    end
    if (reg_q.size() == 0 && lcg_range(rng, 0, 19) == 0) random_config_write(xing + 1);
    run_xings(1);
  end
endtask

// ---------------------------------------------------------------- alignment delay
task automatic test_align_delay();
  /*verilator no_inline_task*/
  int rounds;
  int a;
  int unsigned v;
  int unsigned delays[$];
  for (int m = 0; m < NUM_MODULES; m++) delays.push_back((m % 3 == 0) ? 0 : (m % 3 == 1) ? 7 : 15);
  if (reg_path == PATH_I2C) set_align_all(delays);
  else for (int m = 0; m < NUM_MODULES; m++) set_align(m, delays[m]);
  set_state('0, '0);
  run_xings(300);
  reg_write(REG_ALIGN_DELAY, 3, ERR_ALIGN_ACTIVE);
  reg_read(REG_ALIGN_DELAY, v, 0);
  if (v != align_delay[0]) fail($sformatf("refused ALIGN_DELAY write changed it to %0d", v));
  // Impulses on a zero background, every delay 0..15 over the rounds.
  rounds = (16 + NUM_MODULES - 1) / NUM_MODULES;
  for (int r = 0; r < rounds; r++) begin
    set_traffic(TR_ZERO, 0.0, 0.0);
    set_state('1, '0);
    run_xings(2);
    delays = {};
    for (int m = 0; m < NUM_MODULES; m++) delays.push_back((m + r * NUM_MODULES) % 16);
    if (reg_path == PATH_I2C) set_align_all(delays);
    else for (int m = 0; m < NUM_MODULES; m++) set_align(m, delays[m]);
    set_state('0, '0);
    run_xings(20);
    meas = MEAS_LAT;
    for (int k = 0; k < 2; k++) begin
      for (int m = 0; m < NUM_MODULES; m++) begin
        a = xing + 2 + (m % 3);
        impulse_at[16*a+m] = 1;
        lat_pending[m].push_back(a);
      end
      run_xings(30);
    end
    meas = MEAS_NONE;
  end
  for (int d = 0; d < 16; d++) begin
    $display(
        "FIGURE align_delay %0d: latency %0d..%0d crossings after the aligned input (%0d impulses)",
        d, lat_by_delay_min[d], lat_by_delay_max[d], lat_by_delay_n[d]);
    if (lat_by_delay_n[d] == 0) fail($sformatf("no impulse measured at delay %0d", d));
  end
endtask

// ---------------------------------------------------------------- configuration under traffic
task automatic test_config();
  /*verilator no_inline_task*/
  int writes;
  for (int m = 0; m < NUM_MODULES; m++) set_align(m, lcg_range(rng, 0, 15));
  for (int k = 0; k < TEST_PATTERN_REGS; k++) reg_write(REG_TEST_PATTERN + 4 * k, lcg_next(rng), 0);
  set_traffic(TR_MIX, 0.4, 0.01);
  set_fc_rates(0.0, 0.08, 0.0, 0.0);
  fc_p_link_reset = 0.0;
  set_state('0, '0);
  writes = 0;
  for (int i = 0; i < run_len / 2; i++) begin
    if (reg_q.size() == 0 && lcg_real(rng) < 0.6) begin
      random_config_write(xing + 1);
      writes++;
    end
    run_xings(1);
  end
  $display("FIGURE config: %0d register accesses placed on their crossings", writes);
endtask

// ---------------------------------------------------------------- refusals
task automatic test_regs();
  /*verilator no_inline_task*/
  int unsigned v;
  reg_op op1;
  reg_op op2;
  int x;
  run_xings(2);
  // read-only: the first refusal is captured
  reg_write(REG_ID, 32'h1234, ERR_READ_ONLY);
  run_xings(1);  // side effects of the access before are in force from the next crossing
  run_xings(1);
  reg_read(REG_ERR_CODE, v, 0);
  if (v != {REG_ID, 8'h00, ERR_READ_ONLY}) fail($sformatf("ERR_CODE %08h after ID write", v));
  run_xings(1);
  reg_read(REG_ERR_STATUS, v, 0);
  if (!v[ERRS_REG]) fail($sformatf("ERR_STATUS %02h without REG after a refusal", v));
  tick();
  if (alarm !== 1'b1) fail("alarm_o low after a refusal");
  reg_write(REG_BUILD, 0, ERR_READ_ONLY);
  reg_write(REG_FC_STATUS, 0, ERR_READ_ONLY);
  reg_write(REG_MOD_STATE, 0, ERR_READ_ONLY);
  run_xings(1);
  reg_read(REG_ERR_CODE, v, 0);
  if (v != {REG_ID, 8'h00, ERR_READ_ONLY})
    fail($sformatf("ERR_CODE %08h not the first refusal", v));
  // RC: any write clears; the next refusal is captured
  reg_write(REG_ERR_CODE, 32'hFFFF_FFFF, 0);
  run_xings(1);
  reg_read(REG_ERR_CODE, v, 0);
  if (v != 0) fail($sformatf("ERR_CODE %08h after a write", v));
  reg_write(REG_CTX_CMD, 0, ERR_CMD_REFUSED);  // op 0: never accepted
  run_xings(1);
  reg_read(REG_ERR_CODE, v, 0);
  if (v != {REG_CTX_CMD, 8'h00, ERR_CMD_REFUSED})
    fail($sformatf("ERR_CODE %08h after CTX_CMD op 0", v));
  // context registers with the commit FSM in IDLE (Refusals, Context registers and windows)
  reg_write(REG_CTX_CMD, {4'(NUM_MODULES), 8'(CTX_OP_STAGE)}, ERR_CMD_REFUSED);
  reg_write(REG_CTX_CMD, {4'(0), 8'(CTX_OP_COMMIT)}, ERR_CMD_REFUSED);
  reg_write(REG_CTX_CMD, {4'(0), 8'(CTX_OP_ABORT)}, ERR_CMD_REFUSED);
  reg_write(REG_CTX_CMD, {4'(NUM_MODULES), 8'(CTX_OP_QUARANTINE)}, ERR_CMD_REFUSED);
  reg_write(REG_CTX_CMD, {4'(NUM_MODULES + 1), 8'(CTX_OP_CLEAR)}, ERR_CMD_REFUSED);
  reg_write(REG_CTX_STATUS, 0, ERR_READ_ONLY);
  reg_write(REG_STAGE_CRC, 0, ERR_STAGE_CLOSED);
  reg_write(REG_CORR_CNT, 0, 0);
  reg_write(REG_UNCORR_CNT + 4 * NUM_MODULES, 0, 0);
  reg_write(REG_CORR_CNT + 4 * (NUM_MODULES + 1), 0, ERR_RESERVED_ADDR);
  reg_write(REG_WDOG_TRIP_CNT, 0, 0);
  reg_write(REG_WDOG_LAST, 0, ERR_READ_ONLY);
  reg_write(REG_CTX_WIN, 0, ERR_BANK_ACTIVE);
  reg_write(REG_CTX_WIN + 1024 * (NUM_MODULES - 1) + 4 * (CTX_IMAGE_WORDS - 1), 0, ERR_BANK_ACTIVE);
  reg_write(REG_CTX_WIN + 4 * CTX_IMAGE_WORDS, 0, ERR_RESERVED_ADDR);
  reg_write(REG_CTX_WIN + 1024 * NUM_MODULES, 0, ERR_RESERVED_ADDR);
  reg_write(REG_STAGE_WIN + 4, 0, ERR_STAGE_CLOSED);
  reg_write(REG_STAGE_WIN + 4 * CTX_IMAGE_WORDS, 0, ERR_RESERVED_ADDR);
  reg_write(REG_CTX_CMD + 12, 0, ERR_RESERVED_ADDR);
  reg_write(16'h0028, 0, ERR_RESERVED_ADDR);
  reg_write(16'h0030, 0, ERR_RESERVED_ADDR);
  reg_write(16'h0009, 0, ERR_RESERVED_ADDR);
  reg_write(16'hFFFC, 0, ERR_RESERVED_ADDR);
  reg_write(REG_CAL + 4 * NUM_CELLS, 0, ERR_RESERVED_ADDR);
  if (NUM_MODULES < 16) begin
    reg_write(REG_ALIGN_DELAY + 4 * NUM_MODULES, 0, ERR_RESERVED_ADDR);
    reg_write(REG_SHIFT_IN + 4 * NUM_MODULES, 0, ERR_RESERVED_ADDR);
    reg_write(REG_CAL + 256 * NUM_MODULES, 0, ERR_RESERVED_ADDR);
  end
  // reads of reserved addresses return 0 and are recorded
  reg_write(REG_ERR_CODE, 0, 0);
  run_xings(1);
  reg_read(16'h0030, v, ERR_READ_RESERVED);
  if (v != 0) fail($sformatf("reserved read returned %08h", v));
  run_xings(1);
  reg_read(16'h0034, v, ERR_READ_RESERVED);
  run_xings(1);
  reg_read(REG_ERR_CODE, v, 0);
  if (v != {16'h0030, 8'h00, ERR_READ_RESERVED})
    fail($sformatf("ERR_CODE %08h after a reserved read", v));
  // W1C
  reg_write(REG_ERR_STATUS, 0, 0);
  run_xings(1);
  reg_read(REG_ERR_STATUS, v, 0);
  if (!v[ERRS_REG]) fail("ERR_STATUS.REG cleared by writing 0");
  reg_write(REG_ERR_STATUS, 32'h1 << ERRS_REG, 0);
  run_xings(1);
  reg_read(REG_ERR_STATUS, v, 0);
  if (v[ERRS_REG]) fail("ERR_STATUS.REG not cleared by writing 1");
  tick();
  if (alarm !== (v[ERR_STATUS_BITS-1:0] != 0))
    fail($sformatf("alarm_o %b with ERR_STATUS %02h", alarm, v));
  // ALIGN_DELAY only while quarantined
  set_align(1, 9);
  set_state(ALL_MODULES & ~1, '0);
  run_xings(2);
  reg_write(REG_ALIGN_DELAY, 5, ERR_ALIGN_ACTIVE);
  run_xings(1);
  reg_read(REG_ALIGN_DELAY, v, 0);
  if (v != 0) fail($sformatf("ALIGN_DELAY[0] %0d after a refused write", v));
  // a second write in one crossing
  run_xings(1);
  x = xing + 1;
  op1 = reg_at(x, 0, 1, REG_TRAIN_LEN, 7, 0);
  op2 = reg_at(x, 6, 1, REG_TRAIN_LEN, 9, ERR_WRITE_BUSY);
  op2.busy_ok = 1;
  reg_wait_done(op2);
  if (op1.req_xing != op2.req_xing) fail("the two writes did not land in one crossing");
  run_xings(1);
  reg_read(REG_TRAIN_LEN, v, 0);
  if (v != 7) fail($sformatf("TRAIN_LEN %0d after a refused second write", v));
  // reserved bits read 0
  reg_write(REG_CTRL, 32'hFFFF_FFFF, 0);
  run_xings(1);
  reg_read(REG_CTRL, v, 0);
  if (v != 1) fail($sformatf("CTRL reads %08h", v));
  reg_write(REG_TRAIN_LEN, 32'hFFFF_FF03, 0);
  run_xings(1);
  reg_read(REG_TRAIN_LEN, v, 0);
  if (v != 3) fail($sformatf("TRAIN_LEN reads %08h", v));
  reg_write(REG_BCR_VALUE, 32'hFFFF_F005, 0);
  run_xings(1);
  reg_read(REG_BCR_VALUE, v, 0);
  if (v != 5) fail($sformatf("BCR_VALUE reads %08h", v));
  reg_write(REG_ALIGN_DELAY + 4, 32'hFFFF_FFF3, 0);
  align_delay[1] = 3;
  run_xings(1);
  reg_read(REG_ALIGN_DELAY + 4, v, 0);
  if (v != 3) fail($sformatf("ALIGN_DELAY[1] reads %08h", v));
  reg_write(REG_SHIFT_IN + 4, 32'hFFFF_FFF1, 0);
  run_xings(1);
  reg_read(REG_SHIFT_IN + 4, v, 0);
  if (v != 1) fail($sformatf("SHIFT_IN[1] reads %08h", v));
  reg_write(REG_CAL + 4 * 5, 32'hFFFF_FFFF, 0);
  run_xings(1);
  reg_read(REG_CAL + 4 * 5, v, 0);
  if (v != 32'h03FF_03FF) fail($sformatf("CAL[0][5] reads %08h", v));
  reg_write(REG_TEST_PATTERN, 32'hFFFF_FFFF, 0);
  run_xings(1);
  reg_read(REG_TEST_PATTERN, v, 0);
  if (v != 32'h07FF_FFFF) fail($sformatf("TEST_PATTERN[0] reads %08h", v));
  run_xings(1);
  reg_read(REG_CAL + 256 * (NUM_MODULES - 1) + 4 * 47, v, 0);
  if (v != 32'h0200_0000) fail($sformatf("CAL reset value reads %08h", v));
  run_xings(1);
  reg_read(REG_ORBIT_LEN, v, 0);
  if (v != ORBIT_LEN_RESET) fail($sformatf("ORBIT_LEN reset value reads %0d", v));
  run_xings(20);
endtask

// ---------------------------------------------------------------- reads around the commit
// Register writes and state changes: a write requested on phase 2 of crossing j commits at the
// end of phase 9; a read of the same register requested on phase 9 of j returns the new value,
// one on phase 8 the old. One crossing can hold only one of the two reads (the bus answers within
// 4 cycles), so each register is written twice: read on phase 9 after the first, on 8 after the
// second.
task automatic test_regs_phase9();
  /*verilator no_inline_task*/
  int addrs[5] = '{REG_TRAIN_LEN, REG_BCR_VALUE, REG_ORBIT_LEN, REG_TEST_PATTERN + 4 * 7,
                   REG_CAL + 256 * (NUM_MODULES - 1) + 4 * 13};
  int unsigned masks[5] = '{32'h0000_00FF, 32'h0000_0FFF, 32'h0000_0FFF, 32'h07FF_FFFF,
                            32'h03FF_03FF};
  int unsigned old_v;
  int unsigned new_v;
  int read_phase;
  int x;
  int n_checks;
  reg_op wr;
  reg_op rd;
  set_state('0, '0);
  n_checks = 0;
  for (int k = 0; k < 5; k++) begin
    for (int r = 0; r < 2; r++) begin
      read_phase = (r == 0) ? CYCLES_PER_XING - 1 : CYCLES_PER_XING - 2;
      reg_read(addrs[k], old_v, 0);
      do begin
        new_v = lcg_next(rng) & masks[k];
        if (addrs[k] == REG_ORBIT_LEN) new_v = 32'(lcg_range(rng, 20, 3564));
      end while (new_v == old_v);
      x = xing + 1;
      wr = reg_at(x, 2, 1, addrs[k], new_v, 0);
      rd = reg_at(x, read_phase, 0, addrs[k], 0, 0);
      reg_wait_done(rd);
      n_checks++;
      if (wr.req_xing != x || wr.req_phase != 2 || rd.req_xing != x ||
          rd.req_phase != read_phase) begin
        fail($sformatf("register %04h: write at (%0d, %0d), read at (%0d, %0d), planned (%0d, 2) and (%0d, %0d)",
                       addrs[k], wr.req_xing, wr.req_phase, rd.req_xing, rd.req_phase, x, x,
                       read_phase));
      end else if (rd.rsp_rdata != ((r == 0) ? new_v : old_v)) begin
        fail($sformatf("register %04h written %08h on (%0d, 2) over %08h: read on phase %0d returns %08h, expected the %s value",
                       addrs[k], new_v, x, old_v, read_phase, rd.rsp_rdata,
                       (r == 0) ? "new" : "old"));
      end
      run_xings(2);
      reg_read(addrs[k], old_v, 0);
      if (old_v != new_v) fail($sformatf("register %04h reads %08h after the commit of %08h",
                                         addrs[k], old_v, new_v));
    end
  end
  $display("FIGURE regs_phase9: %0d write/read pairs, read on phase 9 new and on phase 8 old",
           n_checks);
  run_xings(LATENCY_XINGS + 2);
endtask

// ---------------------------------------------------------------- fast commands
task automatic test_fc();
  /*verilator no_inline_task*/
  int unsigned v;
  int t0;
  int k;
  int zeros;
  int own_train;
  int x;
  int invalid_codes[8] = '{8'h00, 8'hFF, 8'hA4, 8'hAB, 8'h97, 8'hF1, 8'h54, 8'h5A};
  string seq;
  set_state('0, '0);
  reg_write(REG_ORBIT_LEN, 24, 0);
  reg_write(REG_BCR_VALUE, 0, 0);
  run_xings(12);
  // BCR on the last crossing of an orbit: one boundary
  t0 = xing - LATENCY_XINGS - 1;
  if (!bc_seen.exists(t0)) fail("no BC seen");
  k = xing + 2;
  while ((bc_seen[t0] + k - t0) % 24 != 23) k++;
  fc_sched[k] = FC_BCR;
  run_xings(k - xing + LATENCY_XINGS + 4);
  zeros = 0;
  seq   = "";
  for (int t = k - 3; t <= k + 3; t++) begin
    seq = {seq, $sformatf(" %0d", bc_seen[t])};
    if (t >= k - 2 && t <= k + 2 && bc_seen[t] == 0) zeros++;
  end
  $display("FIGURE fc: BCR on the last crossing of an orbit (aligned %0d), BC%s; %0d boundary", k,
           seq, zeros);
  if (zeros != 1 || bc_seen[k] != 0) fail("BCR on the last crossing of an orbit: not one boundary");
  // BCR with a value, and on the first crossing of an orbit
  reg_write(REG_BCR_VALUE, 7, 0);
  run_xings(2);
  fc_sched[xing+3] = FC_BCR;
  run_xings(10);
  reg_write(REG_BCR_VALUE, 0, 0);
  t0 = xing - LATENCY_XINGS - 1;
  k  = xing + 2;
  while ((bc_seen[t0] + k - t0) % 24 != 0) k++;
  fc_sched[k] = FC_BCR;
  run_xings(k - xing + 4);
  // RESYNC under saturation, packer busy
  set_traffic(TR_SAT, 0.0, 0.0);
  for (int i = 0; i < 3; i++) begin
    fc_sched[xing+3+lcg_range(rng, 0, 5)] = FC_RESYNC;
    run_xings(12);
  end
  set_traffic(TR_MIX, 0.4, 0.0);
  // TEST: single, back to back, and with a pattern write in force
  for (int i = 0; i < TEST_PATTERN_REGS; i++) reg_write(REG_TEST_PATTERN + 4 * i, lcg_next(rng), 0);
  x = xing + 2;
  fc_sched[x] = FC_TEST;
  fc_sched[x+1] = FC_TEST;
  fc_sched[x+5] = FC_TEST;
  run_xings(8);
  // LINK_RESET: default TRAIN_LEN 16, restarted inside the window, then 3, 0 and 1
  own_train = 0;
  x = xing + 2;
  fc_sched[x] = FC_LINK_RESET;
  fc_sched[x+5] = FC_LINK_RESET;
  own_train += 5 + 16;
  run_xings(26);
  reg_write(REG_TRAIN_LEN, 3, 0);
  fc_sched[xing+2] = FC_LINK_RESET;
  own_train += 3;
  run_xings(8);
  reg_write(REG_TRAIN_LEN, 0, 0);
  fc_sched[xing+2] = FC_LINK_RESET;
  run_xings(8);
  reg_write(REG_TRAIN_LEN, 1, 0);
  fc_sched[xing+2] = FC_LINK_RESET;
  own_train += 1;
  run_xings(8);
  // invalid codes, missing strobes and off-phase strobes
  for (int i = 0; i < 8; i++) fc_sched[xing+2+2*i] = invalid_codes[i];
  fc_sched[xing+3] = -1;
  fc_sched[xing+5] = -1;
  for (int p = 1; p < 10; p++) fc_off_sched[xing+2+p] = p;
  run_xings(24);
  run_xings(LATENCY_XINGS + 2);
  reg_read(REG_FC_CODE_ERR_CNT, v, 0);
  $display("FIGURE fc: FC_CODE_ERR_CNT %0d (driven %0d)", v, n_fc_invalid);
  if (v != n_fc_invalid) fail("FC_CODE_ERR_CNT differs from the invalid codes driven");
  reg_read(REG_FC_PHASE_ERR_CNT, v, 0);
  $display("FIGURE fc: FC_PHASE_ERR_CNT %0d (driven %0d)", v, n_fc_offphase);
  if (v != n_fc_offphase) fail("FC_PHASE_ERR_CNT differs from the off-phase strobes driven");
  reg_read(REG_TRAIN_DROP_CNT, v, 0);
  $display("FIGURE fc: TRAIN_DROP_CNT %0d, training frames seen %0d, by the command list %0d", v,
           n_train_seen, own_train);
  if (v != own_train || n_train_seen != own_train) fail("training frame count");
  reg_read(REG_ERR_STATUS, v, 0);
  if (!v[ERRS_FC]) fail("ERR_STATUS.FC not set");
endtask

// ---------------------------------------------------------------- missing beats
task automatic check_miss_counts();
  /*verilator no_inline_task*/
  int unsigned v;
  int unsigned counts[$];
  if (reg_path == PATH_I2C) reg_read_block(REG_FRAME_ERR_CNT, NUM_MODULES, counts, 0);
  for (int m = 0; m < NUM_MODULES; m++) begin
    if (reg_path == PATH_I2C) v = counts[m];
    else reg_read(REG_FRAME_ERR_CNT + 4 * m, v, 0);
    $display("FIGURE missing: module %0d FRAME_ERR_CNT %0d, arrivals with a missing beat %0d", m,
             v, miss_count[m]);
    if (v != miss_count[m])
      fail($sformatf("FRAME_ERR_CNT[%0d] %0d, driven %0d", m, v, miss_count[m]));
  end
endtask

task automatic test_missing();
  /*verilator no_inline_task*/
  int unsigned v;
  int unsigned zeros[$];
  for (int m = 0; m < NUM_MODULES; m++) zeros.push_back(0);
  set_state('0, '0);
  set_traffic(TR_MIX, 0.4, 0.3);
  run_xings(300);
  set_traffic(TR_MIX, 0.4, 0.0);
  run_xings(2);
  check_miss_counts();
  reg_read(REG_ERR_STATUS, v, 0);
  if (!v[ERRS_FRAME]) fail("ERR_STATUS.FRAME not set");
  if (reg_path == PATH_I2C) begin
    reg_write_block(REG_FRAME_ERR_CNT, zeros, 0);
    for (int m = 0; m < NUM_MODULES; m++) miss_count[m] = 0;
  end else begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      reg_write(REG_FRAME_ERR_CNT + 4 * m, 0, 0);
      miss_count[m] = 0;
    end
  end
  set_traffic(TR_SHOWER, 0.4, 0.5);
  run_xings(150);
  set_traffic(TR_SHOWER, 0.4, 0.0);
  run_xings(2);
  check_miss_counts();
endtask

// ---------------------------------------------------------------- reset under traffic
task automatic test_reset();
  /*verilator no_inline_task*/
  reg_op op;
  for (int round = 0; round < 4; round++) begin
    if (round > 0) start(-1, 2, FC_BCR);
    for (int m = 0; m < NUM_MODULES; m++)
    if (lcg_range(rng, 0, 1) == 0) set_align(m, lcg_range(rng, 0, 15));
    set_traffic(TR_MIX, 0.4, 0.02);
    set_fc_rates(0.02, 0.04, 0.01, 0.01);
    set_state(random_mask(15), '0);
    run_xings(lcg_range(rng, 30, 150));
    if (lcg_range(rng, 0, 1) == 0) op = reg_at(-1, 0, 1, REG_CTRL, 1, 0);  // in flight at reset
    repeat (lcg_range(rng, 0, 9)) tick();
    $display("FIGURE reset: round %0d, reset after %0d crossings locked, on phase %0d", round,
             xing, phase);
  end
endtask

// ---------------------------------------------------------------- worst-case accumulator
// Every weight and bias equal, every activation 255: latents by hand against the model.
function automatic int hand_latent(input int w1v, input int w2v, input int b1, input int b2,
                                   input int sh1, input int sh2, output int pre2_out);
  int taps;
  int pre;
  int y;
  int sum1;
  int row;
  int col;
  bit present;
  sum1 = 0;
  for (int oy = 0; oy < 4; oy++) begin
    for (int ox = 0; ox < 4; ox++) begin
      taps = 0;
      for (int dy = 0; dy < 3; dy++) begin
        for (int dx = 0; dx < 3; dx++) begin
          row = 2 * oy + dy;
          col = 2 * ox + dx;
          present = row < 8 && col < 8 && !(row >= 4 && col >= 4);
          if (present) taps++;
        end
      end
      pre = b1 + w1v * 255 * taps;
      pre = (pre < 0) ? 0 : pre;
      y   = (sh1 == 0) ? pre : (pre + (1 << (sh1 - 1))) >> sh1;
      sum1 += 4 * ((y > 255) ? 255 : y);  // four filters alike
    end
  end
  pre = b2 + w2v * sum1;
  pre2_out = pre;
  pre = (pre < 0) ? 0 : pre;
  y = (sh2 == 0) ? pre : (pre + (1 << (sh2 - 1))) >> sh2;
  return (y > 63) ? 63 : y;
endfunction

task automatic test_worstcase();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int variants[7][6] = '{
      '{31, 31, 16383, 16383, 0, 12},
      '{31, 31, 16383, 16383, 0, 13},
      '{31, 31, 16383, 16383, 0, 14},
      '{31, 31, 16383, 16383, 0, 15},
      '{31, 31, 16383, 16383, 12, 13},
      '{31, -31, 16383, -16384, 0, 12},
      '{-31, 31, -16384, 16383, 0, 13}
  };
  int hand;
  int pre2;
  int lat[NUM_LATENTS];
  real reals[NUM_LATENTS];
  set_traffic(TR_SAT, 0.0, 0.0);
  for (int v = 0; v < 7; v++) begin
    set_state('1, '0);
    run_xings(LATENCY_XINGS);  // frames in flight have read their context
    gen_uniform_context(variants[v][0], variants[v][1], variants[v][2], variants[v][3],
                        variants[v][4], variants[v][5]);
    pack_context(img);
    for (int b = 0; b < NUM_MODULES; b++) bank_load(b, img);
    set_state('0, '0);
    run_xings(12);
    hand = hand_latent(
        variants[v][0],
        variants[v][1],
        variants[v][2],
        variants[v][3],
        variants[v][4],
        variants[v][5],
        pre2
    );
    trl_model_latents(xing - 8, 0, lat, reals);
    $display(
        "FIGURE worstcase: w1 %0d w2 %0d bias %0d/%0d shifts %0d/%0d: pre2 %0d, latent by hand %0d, model %0d (double %f)",
        variants[v][0], variants[v][1], variants[v][2], variants[v][3], variants[v][4],
        variants[v][5], pre2, hand, lat[0], reals[0]);
    for (int n = 0; n < NUM_LATENTS; n++) begin
      if (lat[n] != hand) fail($sformatf("model latent %0d is %0d, by hand %0d", n, lat[n], hand));
    end
  end
endtask

// ---------------------------------------------------------------- SECDED upsets
task automatic test_secded();
  /*verilator no_inline_task*/
  mod_state_by_model = 1;  // the double-bit word quarantines module 2 on its own
  run_xings(2);
  // while quarantined and REPORT_CORRECTED clear: no output bit depends on the flip time
  bank_flip(0, CTX_WORDS * 3 + 0, 39'h1 << 5);  // data bit, layer-1 view
  bank_flip(1, CTX_WORDS * 7 + 5, 39'h1 << (DATA_BITS + 2));  // check bit, layer-2 view
  bank_flip(2, CTX_WORDS * 9 + CTX_PARAM_WORD, 39'h3);  // double: threshold word poisoned
  bank_flip(3, CTX_WORDS * 1 + CTX_PARAM_WORD, 39'h1 << 31);  // bias word, layer-1 view
  bank_flip(NUM_MODULES, CTX_WORDS * 4 + 9, 39'h3 << 10);  // staging bank
  run_xings(2);
  set_state('0, random_mask(50));
  run_xings(60);
  reg_write(REG_CTRL, 1, 0);
  run_xings(60);
  void'(reg_at(xing + 1, lcg_range(rng, 0, 9), 1, REG_CTRL, 0, 0));
  run_xings(30);
endtask

// ---------------------------------------------------------------- target: fairness
task automatic test_fairness();
  /*verilator no_inline_task*/
  longint lo;
  longint hi;
  int n_trunc;
  logic [NUM_MODULES-1:0] quar;
  string names[4] = '{
      "module 0 full, others 40%",
      "all saturated",
      "all saturated, module 5 quarantined",
      "modules 0 and 1 full, others 40%"
  };
  set_state('0, '0);
  for (int sc = 0; sc < 4; sc++) begin
    set_traffic(TR_OCC, 0.4, 0.0);
    if (sc == 1 || sc == 2) set_traffic(TR_SAT, 0.0, 0.0);
    tr_mode[0] = TR_SAT;
    if (sc == 3) tr_mode[1] = TR_SAT;
    quar = '0;
    if (sc == 2) quar[5%NUM_MODULES] = 1'b1;
    set_state(quar, '0);
    run_xings(2);
    for (int m = 0; m < NUM_MODULES; m++) begin
      fair_bits[m] = 0;
      fair_always_trunc[m] = 1;
    end
    fair_frames = 0;
    fair_start = xing + 1;
    fair_len = 4096;
    meas = MEAS_FAIR;
    run_xings(fair_len + LATENCY_XINGS + 2);
    meas = MEAS_NONE;
    lo = -1;
    hi = -1;
    n_trunc = 0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (!fair_always_trunc[m]) continue;
      n_trunc++;
      if (lo < 0 || fair_bits[m] < lo) lo = fair_bits[m];
      if (hi < 0 || fair_bits[m] > hi) hi = fair_bits[m];
    end
    $display(
        "FIGURE fairness: %s: %0d modules truncated in every one of %0d crossings, bits above the guarantee %0d..%0d, spread %0d (target <= 100)",
        names[sc], n_trunc, fair_frames, lo, hi, hi - lo);
    if (fair_frames != fair_len)
      fail($sformatf("fairness window measured %0d frames", fair_frames));
    if (n_trunc > 0 && hi - lo > 100) fail($sformatf("fairness spread %0d above 100", hi - lo));
  end
  $display("FIGURE fairness: packets within their guarantee truncated: %0d (target 0)",
           fair_violations);
endtask

// ---------------------------------------------------------------- target: accuracy
task automatic test_accuracy();
  /*verilator no_inline_task*/
  int  x;
  int  i;
  real share;
  $display(
      "RULE images: 2-D Gaussian, centre on a random cell +-0.5, sigma U[0.6, 2.0] cells, energy log-U[50, 12800], codes rounded down");
  $display(
      "RULE contexts: weights U[-31, 31] from the seeded LCG, SHIFT_L1 = ceil(log2(3 * 31)) = 7, SHIFT_L2 = ceil(log2(8 * 31)) + 2 = 10, biases U[-4, 4] output LSB, threshold 0");
  $display("RULE calibration: pedestal U[0, 3], gain U[448, 576], SHIFT_IN 1");
  set_traffic(TR_SHOWER, 0.0, 0.0);
  x = xing + 1;
  i = 0;
  for (int m = 0; m < NUM_MODULES; m++) begin
    void'(reg_at(x + i, 0, 1, REG_SHIFT_IN + 4 * m, 1, 0));
    i++;
    for (int c = 0; c < NUM_CELLS; c++) begin
      void'(reg_at(
          x + i,
          lcg_range(
              rng, 0, 9
          ),
          1,
          REG_CAL + 256 * m + 4 * c,
          lcg_range(
              rng, 0, 3
          ) | (lcg_range(
              rng, 448, 576
          ) << 16),
          0
      ));
      i++;
    end
  end
  while (reg_q.size() != 0 || reg_cur != null) tick();
  set_state('0, '0);
  run_xings(4);
  meas = MEAS_ACC;
  run_xings(1200);
  meas  = MEAS_NONE;
  share = (acc_total == 0) ? 0.0 : 100.0 * real'(acc_total - acc_miss) / real'(acc_total);
  $display(
      "FIGURE accuracy: %0d of %0d latents within 1 LSB of the double path: %f%% (target >= 99.5%%)",
      acc_total - acc_miss, acc_total, share);
  if (share < 99.5) fail("accuracy below 99.5%");
endtask

// ---------------------------------------------------------------- target: latency
task automatic test_latency();
  /*verilator no_inline_task*/
  int a;
  int stop;
  set_traffic(TR_ZERO, 0.0, 0.0);
  for (int m = 0; m < NUM_MODULES; m++) set_align(m, lcg_range(rng, 0, 15));
  set_state('0, '0);
  run_xings(20);
  stop = xing + 800;
  for (int m = 0; m < NUM_MODULES; m++) begin
    a = xing + 3 + lcg_range(rng, 0, 10);
    while (a < stop) begin
      impulse_at[16*a+m] = 1;
      lat_pending[m].push_back(a);
      a += 25 + lcg_range(rng, 0, 15);
    end
  end
  meas = MEAS_LAT;
  run_xings(stop - xing + 30);
  meas = MEAS_NONE;
  $display(
      "FIGURE latency: %0d impulses, latency %0d..%0d crossings after the aligned input (target 6)",
      lat_count, lat_min, lat_max);
  if (lat_count == 0 || lat_min != LATENCY_XINGS || lat_max != LATENCY_XINGS)
    fail("latency not constant 6");
endtask

// ---------------------------------------------------------------- staging bank and commit target
// Only the target module with its select set reads the staging bank. A target change drains the
// old and the new target (quarantined for LATENCY_XINGS crossings) as for a bank load.
task automatic test_staging();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  longint unsigned state;
  logic [NUM_MODULES-1:0] drain;
  logic [NUM_MODULES-1:0] s;
  int target;
  int offset;
  int segments;
  int seg_len;
  int m;
  int n_changes;
  int n_loads;
  int n_target_sel;
  int n_target_own;
  int n_other_sel;
  int n_other_own;
  int unsigned delays[$];
  if (reg_path == PATH_I2C) begin
    for (int i = 0; i < NUM_MODULES; i++) delays.push_back(lcg_range(rng, 0, 15));
    set_align_all(delays);
  end else begin
    for (int i = 0; i < NUM_MODULES; i++) set_align(i, lcg_range(rng, 0, 15));
  end
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.02, 0.05, 0.0, 0.0);
  fc_p_link_reset = 0.05;
  set_state('0, random_mask(50));
  segments = 2 * NUM_MODULES + 2;
  seg_len = run_len / segments;
  offset = lcg_range(rng, 0, NUM_MODULES - 1);
  n_changes = 0;
  n_loads = 0;
  n_target_sel = 0;
  n_target_own = 0;
  n_other_sel = 0;
  n_other_own = 0;
  for (int sg = 0; sg < segments; sg++) begin
    // every module is the target twice, with one stretch of no target in between
    target = (sg == segments / 2) ? -1 : (sg + offset) % NUM_MODULES;
    drain  = '0;
    if (commit_target >= 0) drain[commit_target] = 1'b1;
    if (target >= 0) drain[target] = 1'b1;
    set_state(st_quar | drain, st_sel);
    run_xings(LATENCY_XINGS);
    if (sg % 3 == 1) begin  // a new staging context, read only by the drained target
      state = seed_state(seed, 32'h2000 + sg);
      gen_context(state, ctx_profile_e'(lcg_range(state, 0, 2)), lcg_range(state, 0, 3));
      pack_context(img);
      bank_load(STAGING_BANK, img);
      n_loads++;
    end
    set_commit_target(target);
    n_changes++;
    s = st_sel;
    if (target >= 0) s[target] = 1'b1;
    set_state(st_quar & ~drain, s);
    for (int i = 0; i < seg_len; i++) begin
      // select toggles: the state of frame t is sampled at (t + 1, 1), no drain needed
      if (sched_quar.size() == 0 && lcg_range(rng, 0, 19) == 0) begin
        m = (target >= 0 && lcg_range(rng, 0, 1) == 0) ? target :
            lcg_range(rng, 0, NUM_MODULES - 1);
        sched_quar[xing+1] = st_quar;
        sched_sel[xing+1] = st_sel ^ (NUM_MODULES'(1) << m);
      end
      run_xings(1);  // st_quar, st_sel are now the state of aligned crossing xing - 1
      for (int k = 0; k < NUM_MODULES; k++) begin
        if (st_quar[k]) continue;
        if (k == commit_target && st_sel[k]) n_target_sel++;
        else if (k == commit_target) n_target_own++;
        else if (st_sel[k]) n_other_sel++;
        else n_other_own++;
      end
    end
  end
  $display("FIGURE staging: %0d target changes (one to none), %0d staging loads", n_changes,
           n_loads);
  $display(
      "FIGURE staging: active frames: target with select %0d (staging), target without %0d, other with select %0d, other without %0d",
      n_target_sel, n_target_own, n_other_sel, n_other_own);
  if (n_target_sel == 0 || n_target_own == 0 || n_other_sel == 0)
    fail("staging: a select/target combination never occurred");
endtask

// ---------------------------------------------------------------- single-event upsets
// One bit of one copy of u_quarantine, u_sel_staging or u_commit_target flipped at most once a
// crossing, never on the cycle of a state write. Frames must not change (the model is not told);
// each upset is one mismatch cycle, so VOTER_MISMATCH_CNT >= upsets (equal unless the count
// logic adds cycles) and ERR_STATUS.VOTER is set.
task automatic test_upset();
  /*verilator no_inline_task*/
  logic [NUM_MODULES-1:0] q;
  logic [NUM_MODULES-1:0] s;
  int unsigned v;
  int unsigned model_v;
  int n_upsets;
  int n_by_inst[3];
  int inst;
  int width;
  int p;
  int m;
  string names[3] = '{"u_quarantine", "u_sel_staging", "u_commit_target"};
  set_commit_target(lcg_range(rng, 0, NUM_MODULES - 1));  // every module quarantined since reset
  for (int i = 0; i < NUM_MODULES; i++) set_align(i, lcg_range(rng, 0, 15));
  for (int i = 0; i < 8; i++) random_config_write(-1);
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.02, 0.05, 0.0, 0.0);
  fc_p_link_reset = 0.05;
  set_state(random_mask(20), random_mask(50) | (NUM_MODULES'(1) << commit_target));
  n_upsets = 0;
  for (int i = 0; i < 3; i++) n_by_inst[i] = 0;
  for (int i = 0; i < run_len; i++) begin
    if (sched_quar.size() == 0 && lcg_range(rng, 0, 39) == 0) begin
      q = st_quar;
      s = st_sel;
      m = lcg_range(rng, 0, NUM_MODULES - 1);
      if (lcg_range(rng, 0, 1) == 0) q ^= NUM_MODULES'(1) << m;
      else s ^= NUM_MODULES'(1) << m;
      sched_quar[xing+1] = q;
      sched_sel[xing+1]  = s;
    end
    if (reg_q.size() == 0 && lcg_range(rng, 0, 19) == 0) random_config_write(xing + 1);
    if (lcg_range(rng, 0, 1) == 0) begin
      // phase STATE_PHASE + 1 is seen in the time step of the state write: skipped
      do p = lcg_range(rng, 1, 9); while (p == STATE_PHASE + 1);
      run_to(xing, p);
      inst  = lcg_range(rng, 0, 2);
      width = (inst == 2) ? MODULE_IDX_BITS + 1 : NUM_MODULES;
      upset_copy(upset_target_e'(inst), lcg_range(rng, 0, 2), lcg_range(rng, 0, width - 1));
      n_upsets++;
      n_by_inst[inst]++;
    end
    run_xings(1);
  end
  while (reg_q.size() != 0 || reg_cur != null) tick();
  run_xings(2);
  reg_read_unchecked(REG_VOTER_MISMATCH_CNT, v, model_v);
  $display(
      "FIGURE upset: %0d single-copy upsets (%s %0d, %s %0d, %s %0d), VOTER_MISMATCH_CNT %0d (expected >= %0d)",
      n_upsets, names[0], n_by_inst[0], names[1], n_by_inst[1], names[2], n_by_inst[2], v,
      n_upsets);
  if (v < n_upsets) fail($sformatf("VOTER_MISMATCH_CNT %0d below %0d upsets", v, n_upsets));
  reg_read_unchecked(REG_ERR_STATUS, v, model_v);
  if (!v[ERRS_VOTER]) fail($sformatf("ERR_STATUS %02h without VOTER after upsets", v));
  if ((v & ~(32'h1 << ERRS_VOTER)) != model_v)
    fail($sformatf("ERR_STATUS %02h, the model %02h besides VOTER", v, model_v));
  // clear what the model does not know, so the end-of-test sweep compares the rest
  reg_write(REG_VOTER_MISMATCH_CNT, 0, 0);
  reg_write(REG_ERR_STATUS, 32'h1 << ERRS_VOTER, 0);
  run_xings(2);
  reg_read(REG_VOTER_MISMATCH_CNT, v, 0);
  reg_read(REG_ERR_STATUS, v, 0);
endtask

// ---------------------------------------------------------------- single-event upsets, every listed register
// One bit of one copy of a triplicated register of the Test access list, in about three of four
// crossings, on a random phase (flip landing in phase 0..9), never on the cycle of a state write
// and at least a crossing after the previous flip (one mismatch cycle each as trl_health counts
// them). Frames must not change (the model is not told); VOTER_MISMATCH_CNT equals the upsets
// and ERR_STATUS.VOTER is set.
task automatic test_upset_wide();
  /*verilator no_inline_task*/
  logic [NUM_MODULES-1:0] q;
  logic [NUM_MODULES-1:0] s;
  int unsigned v;
  int unsigned model_v;
  int n_upsets;
  int n_by_target[UP_TARGETS];
  int n_phase9;
  int up_xing;
  int n_on_commit;
  int up_phase;
  bit trace_upset;
  upset_target_e target;
  int width;
  int p;
  int m;
  int copy;
  int bit_idx;
  int index;
  longint last_flip_cycle;
  last_flip_cycle = -1;
  set_commit_target(lcg_range(rng, 0, NUM_MODULES - 1));  // every module quarantined since reset
  for (int i = 0; i < NUM_MODULES; i++) set_align(i, lcg_range(rng, 0, 15));
  for (int i = 0; i < 8; i++) random_config_write(-1);
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.02, 0.05, 0.0, 0.0);
  fc_p_link_reset = 0.05;
  set_state(random_mask(20), random_mask(50) | (NUM_MODULES'(1) << commit_target));
  n_upsets = 0;
  n_phase9 = 0;
  n_on_commit = 0;
  trace_upset = $test$plusargs("TRACE_UPSET");
  for (int i = 0; i < UP_TARGETS; i++) n_by_target[i] = 0;
  for (int i = 0; i < run_len; i++) begin
    if (sched_quar.size() == 0 && lcg_range(rng, 0, 39) == 0) begin
      q = st_quar;
      s = st_sel;
      m = lcg_range(rng, 0, NUM_MODULES - 1);
      if (lcg_range(rng, 0, 1) == 0) q ^= NUM_MODULES'(1) << m;
      else s ^= NUM_MODULES'(1) << m;
      sched_quar[xing+1] = q;
      sched_sel[xing+1]  = s;
    end
    if (reg_q.size() == 0 && lcg_range(rng, 0, 19) == 0) random_config_write(xing + 1);
    if (lcg_range(rng, 0, 3) != 0) begin
      // the flip lands in the cycle of phase p - 1; phase STATE_PHASE is that of the state write
      do p = lcg_range(rng, 1, 10); while (p == STATE_PHASE + 1);
      if (p == CYCLES_PER_XING) run_to(xing + 1, 0);
      else run_to(xing, p);
      // a crossing after the last flip: units report to trl_health 2 to 5 cycles after the
      // flip, so two flips a few cycles apart can land in one counted cycle
      while (last_flip_cycle >= 0 && cycle - 1 < last_flip_cycle + CYCLES_PER_XING) tick();
      // never in the cycle of a module-state write: its load of all three copies at that edge
      // overwrites the flip, so no copy ever differs (run_to does not move when the loop starts
      // past phase p, as after set_state)
      while (cycle - 1 == state_write_cycle) tick();
      last_flip_cycle = cycle - 1;
      up_xing = (phase == 0) ? xing - 1 : xing;
      up_phase = (phase == 0) ? CYCLES_PER_XING - 1 : phase - 1;
      if (up_phase == CYCLES_PER_XING - 1) n_phase9++;
      target = upset_target_e'(lcg_range(rng, 0, UP_TARGETS - 1));
      width = (target == UP_COMMIT_TARGET) ? MODULE_IDX_BITS + 1 :
          (target == UP_QUARANTINE || target == UP_SEL_STAGING) ? NUM_MODULES : 64;
      copy = lcg_range(rng, 0, 2);
      bit_idx = lcg_range(rng, 0, width - 1);
      index = lcg_range(rng, 0, 1023);
      upset_copy(target, copy, bit_idx, index);
      ru_note_flip(ru_upset_id(int'(target), index), copy, bit_idx);  // trace (tb_upset_regs.svh)
      n_upsets++;
      n_by_target[target]++;
      if (up_phase == CYCLES_PER_XING - 1 && write_commit_xing.exists(up_xing)) begin
        n_on_commit++;
        $display("UPSET on a commit cycle: %s, crossing %0d", upset_name(target), up_xing);
      end
      if (trace_upset) begin
        run_xings(1);
        while (reg_q.size() != 0 || reg_cur != null) tick();
        run_xings(1);
        reg_read_unchecked(REG_VOTER_MISMATCH_CNT, v, model_v);
        if (v != n_upsets) begin
          $display("UPSET TRACE: %0d upsets, count %0d after %s copy flip landing in (%0d, %0d)",
                   n_upsets, v, upset_name(target), up_xing, up_phase);
          n_upsets = v;
        end
      end
    end
    run_xings(1);
  end
  while (reg_q.size() != 0 || reg_cur != null) tick();
  run_xings(2);
  reg_read_unchecked(REG_VOTER_MISMATCH_CNT, v, model_v);
  for (int i = 0; i < UP_TARGETS; i++) begin
    $display("FIGURE upset %s: %0d", upset_name(upset_target_e'(i)), n_by_target[i]);
    if (n_by_target[i] == 0) fail($sformatf("no upset of %s", upset_name(upset_target_e'(i))));
  end
  $display(
      "FIGURE upset: %0d single-copy upsets (%0d in phase 9, %0d on a write's commit cycle), VOTER_MISMATCH_CNT %0d (expected %0d)",
      n_upsets, n_phase9, n_on_commit, v, n_upsets);
  if (v != n_upsets) fail($sformatf("VOTER_MISMATCH_CNT %0d, %0d upsets", v, n_upsets));
  reg_read_unchecked(REG_ERR_STATUS, v, model_v);
  if (!v[ERRS_VOTER]) fail($sformatf("ERR_STATUS %02h without VOTER after upsets", v));
  if ((v & ~(32'h1 << ERRS_VOTER)) != model_v)
    fail($sformatf("ERR_STATUS %02h, the model %02h besides VOTER", v, model_v));
  // clear what the model does not know, so the end-of-test sweep compares the rest
  reg_write(REG_VOTER_MISMATCH_CNT, 0, 0);
  reg_write(REG_ERR_STATUS, 32'h1 << ERRS_VOTER, 0);
  run_xings(2);
  reg_read(REG_VOTER_MISMATCH_CNT, v, 0);
  reg_read(REG_ERR_STATUS, v, 0);
endtask

// ---------------------------------------------------------------- random, latents over 0..63
task automatic test_random_wide();
  /*verilator no_inline_task*/
  real share;
  for (int k = 0; k < 4; k++) wide_hist[k] = 0;
  wide_total = 0;
  meas = MEAS_WIDE;
  test_random();
  meas  = MEAS_NONE;
  share = (wide_total == 0) ? 0.0 : 100.0 * real'(wide_hist[2] + wide_hist[3]) / real'(wide_total);
  $display(
      "FIGURE random_wide: %0d latents of packets sent, >= 32: %f%% (0..15 %0d, 16..31 %0d, 32..47 %0d, 48..63 %0d)",
      wide_total, share, wide_hist[0], wide_hist[1], wide_hist[2], wide_hist[3]);
  if (wide_hist[3] == 0) fail("random_wide: no latent in 48..63");
endtask

// ---------------------------------------------------------------- counter saturation
// With +SAT_ALL: 65,540 crossings with a missing beat in every arrival, an invalid code in every
// crossing and one single-copy upset in every crossing saturate FRAME_ERR_CNT, FC_CODE_ERR_CNT
// and VOTER_MISMATCH_CNT; read at saturation and after 20 more crossings of events.
task automatic saturate_all();
  /*verilator no_inline_task*/
  int unsigned v;
  int unsigned model_v;
  int unsigned frame_min;
  int unsigned code_cnt;
  int steps[2] = '{65540, 20};
  int p;
  int inst;
  int width;
  int n_upsets;
  n_upsets = 0;
  for (int k = 0; k < 2; k++) begin
    set_traffic(TR_MIX, 0.4, 1.0);
    set_fc_rates(0.0, 0.0, 1.0, 0.0);
    for (int i = 0; i < steps[k]; i++) begin
      do p = lcg_range(rng, 1, 9); while (p == STATE_PHASE + 1);
      run_to(xing, p);
      inst  = lcg_range(rng, 0, 2);
      width = (inst == 2) ? MODULE_IDX_BITS + 1 : NUM_MODULES;
      upset_copy(upset_target_e'(inst), lcg_range(rng, 0, 2), lcg_range(rng, 0, width - 1));
      n_upsets++;
      run_xings(1);
    end
    set_traffic(TR_MIX, 0.4, 0.0);
    set_fc_rates(0.0, 0.0, 0.0, 0.0);
    run_xings(2);
    frame_min = 65536;
    for (int m = 0; m < NUM_MODULES; m++) begin
      reg_read(REG_FRAME_ERR_CNT + 4 * m, v, 0);
      if (v != 65535) fail($sformatf("FRAME_ERR_CNT[%0d] %0d, %0d arrivals", m, v, miss_count[m]));
      if (v < frame_min) frame_min = v;
    end
    reg_read(REG_FC_CODE_ERR_CNT, code_cnt, 0);
    if (code_cnt != 65535)
      fail($sformatf("FC_CODE_ERR_CNT %0d, %0d invalid codes", code_cnt, n_fc_invalid));
    reg_read_unchecked(REG_VOTER_MISMATCH_CNT, v, model_v);
    if (v != 65535) fail($sformatf("VOTER_MISMATCH_CNT %0d, %0d upsets", v, n_upsets));
    if (model_v != 0) fail("the model counts voter mismatches: the clear below is wrong");
    $display(
        "FIGURE saturate_cnt: %0d missing-beat arrivals per module, %0d invalid codes, %0d upsets: FRAME_ERR_CNT lowest %0d, FC_CODE_ERR_CNT %0d, VOTER_MISMATCH_CNT %0d",
        miss_count[0], n_fc_invalid, n_upsets, frame_min, code_cnt, v);
  end
  // the model knows no upsets: clear what it cannot see before the end-of-test sweep
  reg_write(REG_VOTER_MISMATCH_CNT, 0, 0);
  reg_write(REG_ERR_STATUS, 32'h1 << ERRS_VOTER, 0);
  run_xings(2);
endtask

// FC_PHASE_ERR_CNT counts every off-phase strobe: nine a crossing (phases 1..9) reach 65,535 in
// 7,282 crossings. Read half way, at saturation and after more strobes, then cleared.
task automatic test_saturate_cnt();
  /*verilator no_inline_task*/
  int unsigned v;
  int steps[3] = '{3650, 3700, 20};
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  for (int k = 0; k < 3; k++) begin
    fc_off_all = 1;
    run_xings(steps[k]);
    fc_off_all = 0;
    run_xings(2);
    reg_read(REG_FC_PHASE_ERR_CNT, v, 0);
    $display("FIGURE saturate_cnt: FC_PHASE_ERR_CNT %0d after %0d off-phase strobes", v,
             n_fc_offphase);
    if (v != ((n_fc_offphase > 65535) ? 65535 : n_fc_offphase))
      fail($sformatf("FC_PHASE_ERR_CNT %0d, %0d strobes driven", v, n_fc_offphase));
  end
  reg_write(REG_FC_PHASE_ERR_CNT, 0, 0);
  run_xings(1);
  reg_read(REG_FC_PHASE_ERR_CNT, v, 0);
  if (v != 0) fail($sformatf("FC_PHASE_ERR_CNT %0d after a clear", v));
  reg_read(REG_ERR_STATUS, v, 0);
  if (!v[ERRS_FC]) fail("ERR_STATUS.FC not set");
  if ($test$plusargs("SAT_ALL")) saturate_all();
endtask

// Register path per test (doc/testplan.rst, "Register path per test"): the pins where the test's
// untimed accesses are few, on the small build; the large build keeps the backdoor (blocks of 12
// words cost minutes of CPU there, and its runs were not repeated on the pins).
localparam int I2C_BLOCK_MODULES_MAX = 4;

function automatic bit on_i2c(input string name);
  if (NUM_MODULES > I2C_BLOCK_MODULES_MAX) return 0;
  case (name)
    "smoke", "secded", "missing", "align_delay", "staging": return 1;
    default: return 0;
  endcase
endfunction

task automatic run_test(input string name);
  /*verilator no_inline_task*/
  int profile;
  int max_threshold;
  int code;
  // set-up and end of test have one copy each: the tasks are inlined at every call
  case (name)
    "smoke": begin
      profile = CTX_SIGNED;
      max_threshold = 0;
      code = FC_IDLE;
    end
    "random": begin
      profile = -1;
      max_threshold = 3;
      code = (lcg_range(rng, 0, 1) == 0) ? FC_IDLE : FC_BCR;
    end
    "align_delay": begin
      profile = CTX_POSITIVE;
      max_threshold = 0;
      code = FC_IDLE;
    end
    "config": begin
      profile = -1;
      max_threshold = 2;
      code = FC_IDLE;
    end
    "regs", "regs_phase9": begin
      profile = CTX_SIGNED;
      max_threshold = 0;
      code = FC_IDLE;
    end
    "fc": begin
      profile = CTX_SIGNED;
      max_threshold = 0;
      code = FC_IDLE;
    end
    "missing": begin
      profile = -1;
      max_threshold = 2;
      code = FC_IDLE;
    end
    "reset": begin
      profile = -1;
      max_threshold = 2;
      code = FC_BCR;
    end
    "worstcase": begin
      profile = CTX_SIGNED;
      max_threshold = 0;
      code = FC_IDLE;
    end
    "secded": begin
      profile = CTX_SIGNED;
      max_threshold = 0;
      code = FC_IDLE;
    end
    "fairness": begin
      profile = CTX_POSITIVE;
      max_threshold = 0;
      code = FC_IDLE;
    end
    "accuracy": begin
      profile = CTX_SIGNED;
      max_threshold = 0;
      code = FC_IDLE;
    end
    "latency": begin
      profile = CTX_POSITIVE;
      max_threshold = 0;
      code = FC_IDLE;
    end
    "staging": begin
      profile = -1;
      max_threshold = 3;
      code = FC_IDLE;
    end
    "upset", "upset_wide": begin
      profile = -1;
      max_threshold = 3;
      code = FC_BCR;
    end
    "random_wide": begin
      profile = CTX_WIDE;
      max_threshold = 3;
      code = (lcg_range(rng, 0, 1) == 0) ? FC_IDLE : FC_BCR;
    end
    "saturate_cnt": begin
      profile = CTX_SIGNED;
      max_threshold = 0;
      code = FC_IDLE;
    end
    default: begin
      if (ctx_test_known(name)) begin
        run_ctx_test(name);
        return;
      end
      $display("RESULT FAIL test=%s seed=%0d: unknown test", name, seed);
      $finish;
    end
  endcase
  start(profile, max_threshold, code);
  reg_path = on_i2c(name) ? PATH_I2C : PATH_BACKDOOR;
  case (name)
    "smoke": test_smoke();
    "random": test_random();
    "align_delay": test_align_delay();
    "config": test_config();
    "regs": test_regs();
    "regs_phase9": test_regs_phase9();
    "fc": test_fc();
    "missing": test_missing();
    "reset": test_reset();
    "worstcase": test_worstcase();
    "secded": test_secded();
    "fairness": test_fairness();
    "accuracy": test_accuracy();
    "latency": test_latency();
    "staging": test_staging();
    "upset": test_upset();
    "upset_wide": test_upset_wide();
    "random_wide": test_random_wide();
    "saturate_cnt": test_saturate_cnt();
    default: ;
  endcase
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
