// Writes into DUT state (upsets, forced values, the reset-tree upsets): test code queues them and
// one block that never waits makes them, in the time step of the request.

// A DUT variable written from a process that waits (a test task) makes Verilator evaluate the logic
// it feeds at every resumption of any such process; written from this block, only when it runs.
typedef enum int {
  DW_UPSET,            // upset_copy: target, copy, bit_idx, index
  DW_GARBAGE,          // target 0..2 (commit target, quarantine, selection): bit_idx gets ~src_bit
  DW_COMMIT_TARGET,    // all three copies
  DW_MODULE_STATE,     // all three copies of quarantine (value) and selection (index)
  DW_TRAIN_LEFT,       // copies 0 and 1 of the training counter
  DW_PHASE,            // u_fc.u_phase, the copies in copy (a mask)
  DW_PHASE_DUE,        // u_fc.u_phase_due, the copies in copy (a mask)
  DW_COMMIT_STATE,     // copies 0 and 1 of the commit FSM state
  DW_CLEAR_STATE,      // copies 0 and 1 of the clear FSM state
  DW_RST_SYNC,         // synchronizer flop target (copy * 2 + stage) written low
  DW_RST_VOTE_FORCE,   // reset voter of copy target forced low
  DW_RST_VOTE_RELEASE
} dut_write_e;

typedef struct {
  dut_write_e kind;
  int         target;
  int         copy;
  int         bit_idx;
  int         src_bit;
  int         index;
  longint     value;
  realtime    at;  // time of the request
} dut_write_t;

dut_write_t dut_write_q[$];
int         n_dut_write_req = 0;  // requested; its change starts the block
int         n_dut_write_made = 0;

function automatic void dut_write(input dut_write_e kind, input int target = 0, input int copy = 0,
                                  input int bit_idx = 0, input int src_bit = 0,
                                  input int index = 0, input longint value = 0);
  dut_write_t w;
  w.kind = kind;
  w.target = target;
  w.copy = copy;
  w.bit_idx = bit_idx;
  w.src_bit = src_bit;
  w.index = index;
  w.value = value;
  w.at = $realtime;
  dut_write_q.push_back(w);
  n_dut_write_req++;
endfunction

// Called by tb_tasks.svh, which comes first and cannot name the kinds.
function automatic void dut_write_upset(input int target, input int copy, input int bit_idx,
                                        input int index);
  dut_write(DW_UPSET, target, copy, bit_idx, 0, index);
endfunction

function automatic void dut_write_commit_target(input longint value);
  dut_write(DW_COMMIT_TARGET, 0, 0, 0, 0, 0, value);
endfunction

// From the cycle engine too. A variable that two processes of different triggers write by
// non-blocking assignment can lose a write in Verilator (the second trigger of a time step copies
// the variable into its update shadow again), so each copy has one writer in the bench: this
// block, or for CTRL, ORBIT_LEN and the health counters upset_wide's flip blocks (upset_copy
// sends those flips there). The clear state has both; it is forced only in a test without flips.
function automatic void dut_write_module_state(input logic [NUM_MODULES-1:0] quar,
                                               input logic [NUM_MODULES-1:0] sel);
  dut_write(DW_MODULE_STATE, 0, 0, 0, 0, int'(sel), longint'(quar));
endfunction

// Each write exactly as the test made it before: a flip reads the copy in this time step, and the
// writes of one time step land in request order. A task for the force statements; it never waits.
task automatic dut_write_make(input dut_write_t w);
  logic [1:0] c;
  c = 2'(w.copy % 3);
`ifndef TB_TOP_NETLIST
  case (w.kind)
    DW_UPSET: begin
      case (upset_target_e'(w.target))
        UP_QUARANTINE:     `TB_FLIP(dut.u_ctx.u_quarantine, c, w.bit_idx);
        UP_SEL_STAGING:    `TB_FLIP(dut.u_ctx.u_sel_staging, c, w.bit_idx);
        UP_COMMIT_TARGET:  `TB_FLIP(dut.u_ctx.u_commit_target, c, w.bit_idx);
`ifndef TB_FC_NETLIST
        UP_FC_PHASE:       `TB_FLIP(dut.u_fc.u_phase, c, w.bit_idx);
        UP_FC_EVT:         `TB_FLIP(dut.u_fc.u_evt, c, w.bit_idx);
`endif
        UP_MAC_XMETA: begin
          case (w.index % UPSET_XMETA)
            0:       `TB_FLIP(dut.u_mac.g_xmeta[0].u_xmeta, c, w.bit_idx);
            1:       `TB_FLIP(dut.u_mac.g_xmeta[1].u_xmeta, c, w.bit_idx);
            2:       `TB_FLIP(dut.u_mac.g_xmeta[2].u_xmeta, c, w.bit_idx);
            default: `TB_FLIP(dut.u_mac.g_xmeta[3].u_xmeta, c, w.bit_idx);
          endcase
        end
        UP_FMT_S1_XMETA:   `TB_FLIP(dut.u_fmt.u_s1_xmeta, c, w.bit_idx);
        UP_FMT_S2_XMETA:   `TB_FLIP(dut.u_fmt.u_s2_xmeta, c, w.bit_idx);
        UP_PACK_CAP_FLAGS: `TB_FLIP(dut.u_pack.u_cap_flags, c, w.bit_idx);
        UP_ALLOC_START:    `TB_FLIP(dut.u_pack.u_alloc.u_start, c, w.bit_idx);
        UP_ALLOC_DEFICIT:  `TB_FLIP(dut.u_pack.u_alloc.u_deficit, c, w.bit_idx);
        // UP_CTRL, UP_ORBIT_LEN, UP_HEALTH_CNT: upset_copy sends them to the flip blocks
        UP_CTRL:           `TB_FLIP(dut.u_i2c.u_regfile.u_ctrl.u_reg, c, w.bit_idx);
        UP_ORBIT_LEN:      `TB_FLIP(dut.u_i2c.u_regfile.u_orbit_len.u_reg, c, w.bit_idx);
        UP_HEALTH_CNT: begin
          case (w.index % UPSET_HEALTH_CNT)
            0:       `TB_FLIP(dut.u_health.g_cnt[0].u_cnt, c, w.bit_idx);
            1:       `TB_FLIP(dut.u_health.g_cnt[1].u_cnt, c, w.bit_idx);
            2:       `TB_FLIP(dut.u_health.g_cnt[2].u_cnt, c, w.bit_idx);
            3:       `TB_FLIP(dut.u_health.g_cnt[3].u_cnt, c, w.bit_idx);
            4:       `TB_FLIP(dut.u_health.g_cnt[4].u_cnt, c, w.bit_idx);
            5:       `TB_FLIP(dut.u_health.g_cnt[5].u_cnt, c, w.bit_idx);
            6:       `TB_FLIP(dut.u_health.g_cnt[6].u_cnt, c, w.bit_idx);
            default: `TB_FLIP(dut.u_health.g_cnt[7].u_cnt, c, w.bit_idx);
          endcase
        end
        default: ;  // UP_CAL goes through g_cal_upset
      endcase
    end
    DW_GARBAGE: begin
      case (w.target)
        0:       `TB_INVERT(dut.u_ctx.u_commit_target, c, w.bit_idx, w.src_bit);
        1:       `TB_INVERT(dut.u_ctx.u_quarantine, c, w.bit_idx, w.src_bit);
        default: `TB_INVERT(dut.u_ctx.u_sel_staging, c, w.bit_idx, w.src_bit);
      endcase
    end
    DW_COMMIT_TARGET: begin
      for (int i = 0; i < 3; i++)
        dut.u_ctx.u_commit_target.copy_q[i] <= (MODULE_IDX_BITS + 1)'(w.value);
    end
    DW_MODULE_STATE: begin
      for (int i = 0; i < 3; i++) begin
        dut.u_ctx.u_quarantine.copy_q[i]  <= NUM_MODULES'(w.value);
        dut.u_ctx.u_sel_staging.copy_q[i] <= NUM_MODULES'(w.index);
      end
    end
`ifndef TB_FC_NETLIST
    DW_TRAIN_LEFT: begin
      dut.u_fc.u_train_left.copy_q[0] <= TRAIN_LEN_BITS'(w.value);
      dut.u_fc.u_train_left.copy_q[1] <= TRAIN_LEN_BITS'(w.value);
    end
    DW_PHASE: begin
      for (int i = 0; i < 3; i++)
        if (w.copy[i]) dut.u_fc.u_phase.copy_q[i] <= PHASE_BITS'(w.value);
    end
    DW_PHASE_DUE: begin
      for (int i = 0; i < 3; i++)
        if (w.copy[i]) dut.u_fc.u_phase_due.copy_q[i] <= PHASE_BITS'(w.value);
    end
`endif
    DW_COMMIT_STATE: begin
      for (int i = 0; i < 2; i++) dut.u_ctx.u_commit.u_state.copy_q[i] <= 3'(w.value);
    end
    DW_CLEAR_STATE: begin
      for (int i = 0; i < 2; i++) dut.u_ctx.u_clear.u_state.copy_q[i] <= 2'(w.value);
    end
    DW_RST_SYNC: begin
      case (w.target)
        0:       dut.g_rst[0].u_sync.sync_q[0] <= 1'b0;
        1:       dut.g_rst[0].u_sync.sync_q[1] <= 1'b0;
        2:       dut.g_rst[1].u_sync.sync_q[0] <= 1'b0;
        3:       dut.g_rst[1].u_sync.sync_q[1] <= 1'b0;
        4:       dut.g_rst[2].u_sync.sync_q[0] <= 1'b0;
        default: dut.g_rst[2].u_sync.sync_q[1] <= 1'b0;
      endcase
    end
    DW_RST_VOTE_FORCE: begin
      case (w.target)
        0:       force dut.g_rst[0].u_vote.rst_no = 1'b0;
        1:       force dut.g_rst[1].u_vote.rst_no = 1'b0;
        default: force dut.g_rst[2].u_vote.rst_no = 1'b0;
      endcase
    end
    DW_RST_VOTE_RELEASE: begin
      case (w.target)
        0:       release dut.g_rst[0].u_vote.rst_no;
        1:       release dut.g_rst[1].u_vote.rst_no;
        default: release dut.g_rst[2].u_vote.rst_no;
      endcase
    end
    default: ;
  endcase
`endif
endtask

// A write is made in the time step of its request, never later, and none is dropped.
always @(n_dut_write_req) begin
  dut_write_t w;
  while (dut_write_q.size() != 0) begin
    w = dut_write_q.pop_front();
    if (w.at != $realtime)
      fail($sformatf("DUT-state write %s requested at %0t made at %0t", w.kind.name(), w.at,
                     $realtime));
    dut_write_make(w);
    n_dut_write_made++;
  end
end

// From the cycle engine at every falling edge, before the cycle's requests: the last ones all made.
function automatic void dut_write_check();
  if (n_dut_write_made != n_dut_write_req)
    fail($sformatf("%0d DUT-state writes requested, %0d made", n_dut_write_req, n_dut_write_made));
endfunction
