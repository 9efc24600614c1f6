# Context-store proofs, build TRL_BUILD_FORMAL3 (N = 3). check_row: one CRC row update of
# trl_ctx_check equals a bitwise CRC-32 of the row for every register value (CRC register cut).
# check: trl_ctx_check alone against the plain reference, rows in any order, every input free.
# check_step: the value the CRC register loads on a row update is the bitwise update, one cycle after
# any state (ABC: two frames from a free state, global BDDs). check_ref: the check against the
# reference with its own bitwise CRC; the load value on a row update taken from check_step, and the
# reference's next CRC value cut free (the same free value feeds both registers, so the proof holds
# for the bitwise one).
# view: trl_ctx with the banks' read data, the check result and the register bus free; views,
# select and target ownership, stream row.
[tasks]
check_row
check_row_pairs
check
check_step
check_ref
view

[options]
check_row: mode bmc
check_row: depth 6
check_row_pairs: mode bmc
check_row_pairs: depth 6
check: mode prove
check_step: mode prove
check_ref: mode prove
view: mode prove

[engines]
check_row: smtbmc bitwuzla
check_row_pairs: smtbmc bitwuzla
check: abc pdr
# frame 1 of the unrolled pair is the assertion one cycle after a free state
check_step: abc frames -F 2; comb; cone -O 1 -R 1; strash; collapse -B 500000; strash; pdr
check_ref: abc scorr; pdr
view: abc pdr

[script]
check_row: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D CHECK_ROW -f trl_ctx.f trl_ctx_check.sv trl_formal_check.sv --top trl_formal_check
check_row_pairs: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D CHECK_ROW -D CHECK_ROW_PAIRS -f trl_ctx.f trl_ctx_check.sv trl_formal_check.sv --top trl_formal_check
check: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -f trl_ctx.f trl_ctx_check.sv trl_formal_check.sv --top trl_formal_check
check_step: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D CHECK_STEP -f trl_ctx.f trl_ctx_check.sv trl_formal_check.sv --top trl_formal_check
check_ref: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D REF_CRC -f trl_ctx.f trl_ctx_check.sv trl_formal_check.sv --top trl_formal_check
view: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -f trl_ctx_view.f --top trl_formal_view
check_row: prep -top trl_formal_check
check_row_pairs: prep -top trl_formal_check
check: prep -top trl_formal_check
check_step: prep -top trl_formal_check
check_ref: prep -top trl_formal_check
view: prep -top trl_formal_view
view: cutpoint w:u_dut.g_bank*.u_bank.rd_data_o w:u_dut.u_commit.u_check.done_o w:u_dut.u_commit.u_check.code_o
check_row: cutpoint w:u_dut.crc_q
check_row_pairs: cutpoint w:u_dut.crc_q
check: cutpoint w:u_dut.crc_fed
check_step: cutpoint w:u_dut.crc_q
check_ref: cutpoint w:u_dut.crc_fed
check_ref: connect -nomap -set u_dut.crc_fed crc_fed_model
check_ref: cutpoint w:u_props.ref_crc_next

[files]
trl_ctx.f
trl_ctx_view.f
rtl/trl_pkg.sv
rtl/trl_tmr_reg.sv
rtl/trl_ctx_check.sv
rtl/trl_timing_if.sv
rtl/trl_cfg_if.sv
rtl/trl_ctx_stream_if.sv
rtl/trl_ctx_acc_if.sv
rtl/trl_health_if.sv
rtl/trl_regarray.sv
rtl/trl_secded_dec.sv
rtl/trl_secded_enc.sv
rtl/trl_ctx_scrub.sv
rtl/trl_ctx_commit.sv
rtl/trl_ctx_clear.sv
rtl/trl_ctx_acc.sv
rtl/trl_ctx.sv
dv/sva/trl_formal_ctx_props.sv
dv/formal/trl_formal_check.sv
dv/formal/trl_formal_view.sv
