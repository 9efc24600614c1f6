# Commit FSM proofs, build TRL_BUILD_FORMAL3: SWAP only after a passing check. check: the real
# trl_ctx_check, its CRC register cut free (the rules read the check's code, not the CRC value);
# check_full: the same without the cut (does not close); free: a free check result; free_copy:
# free result and copy 2 of the state free.
# progress_free: free check result, the real clear engine; each command's effect at its step,
# selects and target only for the commit. progress_seq_free: the SWAP sequence's steps.
# progress_bound_free: IDLE within 16 steps of the SWAP. progress_clear_free: a CLEAR done within
# its bound.
[tasks]
check
check_full
free
free_copy
cover_free
cover_check
progress_free
progress_seq_free
progress_clear_free
progress_bound_free

[options]
check: mode prove
check_full: mode prove
free: mode prove
free_copy: mode prove
cover_free: mode cover
cover_check: mode cover
depth 30
progress_free: mode prove
progress_seq_free: mode prove
progress_clear_free: mode prove
progress_bound_free: mode prove
cover_free: depth 70
cover_check: depth 70
cover_free: vcd off
cover_check: vcd off

[engines]
check: abc scorr; pdr
check_full: abc scorr; pdr
free: abc pdr
free_copy: abc pdr
progress_free: abc pdr
progress_seq_free: abc pdr
progress_clear_free: abc pdr
progress_bound_free: abc pdr
cover_free: smtbmc bitwuzla
cover_check: smtbmc bitwuzla

[script]
check: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -f trl_commit.f trl_ctx_check.sv --top trl_formal_commit
free: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D FREE_CHECK -f trl_commit.f trl_formal_check_free.sv --top trl_formal_commit
free_copy: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D FREE_CHECK -D FREE_COPY -f trl_commit.f trl_formal_check_free.sv --top trl_formal_commit
cover_free: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D COVER -D FREE_CHECK -f trl_commit.f trl_formal_check_free.sv --top trl_formal_commit
check_full: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -f trl_commit.f trl_ctx_check.sv --top trl_formal_commit
cover_check: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D COVER -f trl_commit.f trl_ctx_check.sv --top trl_formal_commit
progress_free: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D FREE_CHECK -D PROGRESS -f trl_commit.f trl_formal_check_free.sv --top trl_formal_commit
progress_seq_free: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D FREE_CHECK -D PROGRESS -D PROGRESS_SEQ -f trl_commit.f trl_formal_check_free.sv --top trl_formal_commit
progress_clear_free: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D FREE_CHECK -D PROGRESS -D PROGRESS_CLEAR -f trl_commit.f trl_formal_check_free.sv --top trl_formal_commit
progress_bound_free: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D FREE_CHECK -D PROGRESS -D PROGRESS_BOUND -f trl_commit.f trl_formal_check_free.sv --top trl_formal_commit
prep -top trl_formal_commit
check: cutpoint w:u_dut.u_check.crc_q
cover_check: cutpoint w:u_dut.u_check.crc_q
free_copy: cutpoint c:$driver$u_dut.u_state.copy_q?2?

[files]
trl_commit.f
rtl/trl_pkg.sv
rtl/trl_tmr_reg.sv
rtl/trl_ctx_check.sv
rtl/trl_ctx_commit.sv
rtl/trl_ctx_clear.sv
dv/sva/trl_formal_props.sv
dv/sva/trl_formal_ctx_props.sv
dv/formal/trl_formal_commit.sv
dv/formal/trl_formal_check_free.sv
