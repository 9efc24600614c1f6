# Commit FSM proofs, build TRL_BUILD_FORMAL3: SWAP only after a passing check. check: the real
# trl_ctx_check; free: a free check result; free_copy: free result and copy 2 of the state free.
[tasks]
check
free
free_copy
cover_free
cover_check

[options]
check: mode prove
free: mode prove
free_copy: mode prove
cover_free: mode cover
cover_check: mode cover
depth 30
cover_free: depth 70
cover_check: depth 70
cover_free: vcd off
cover_check: vcd off

[engines]
check: abc pdr
free: abc pdr
free_copy: abc pdr
cover_free: smtbmc bitwuzla
cover_check: smtbmc bitwuzla

[script]
check: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -f trl_commit.f trl_ctx_check.sv --top trl_formal_commit
free: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D FREE_CHECK -f trl_commit.f trl_formal_check_free.sv --top trl_formal_commit
free_copy: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D FREE_CHECK -D FREE_COPY -f trl_commit.f trl_formal_check_free.sv --top trl_formal_commit
cover_free: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D COVER -D FREE_CHECK -f trl_commit.f trl_formal_check_free.sv --top trl_formal_commit
cover_check: read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -D COVER -f trl_commit.f trl_ctx_check.sv --top trl_formal_commit
prep -top trl_formal_commit
free_copy: cutpoint c:$driver$u_dut.u_state.copy_q?2?

[files]
trl_commit.f
rtl/trl_pkg.sv
rtl/trl_tmr_reg.sv
rtl/trl_ctx_check.sv
rtl/trl_ctx_commit.sv
dv/sva/trl_formal_props.sv
dv/formal/trl_formal_commit.sv
dv/formal/trl_formal_check_free.sv
