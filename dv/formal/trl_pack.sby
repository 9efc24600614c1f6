# Packer proofs, build TRL_BUILD_FORMAL3 (N = 3, one lane, C = 160, G = 53, K = 4, S = 6).
# level: k-induction, depth 24. guarantee, frame: bounded, 36 cycles from reset (the first frame
# checked at cycle 34); k-induction at depth 21 did not finish.
# guarantee_free, frame_free: assume-guarantee split. u_level and u_start are cut free and only
# held to what the level task proves (voted D_m in -8..8, sum 0, s < N; copies equal, loaded only
# on en_i), so the first frame, checked at cycle 34 (depth 36, abc bmc3), sees every deficit and
# start state. They also assume the rank counting fact of the checked frame's descriptors, which
# the rank_lemma task proves from the descriptor rules. frame_free checks the packets (once_ok),
# frame_cap_free the length, zero fill and training frame (cap_ok, train_ok).
# Only the first frame after the lock is checked; one with a real frame before it needs depth 46.
[tasks]
guarantee
frame
level
cover
guarantee_free
frame_free
frame_cap_free
rank_lemma

[options]
guarantee: mode bmc
guarantee: depth 36
frame: mode bmc
frame: depth 36
level: mode prove
level: depth 24
cover: mode cover
cover: depth 40
cover: vcd off
guarantee_free: mode bmc
guarantee_free: depth 36
frame_free: mode bmc
frame_free: depth 36
frame_cap_free: mode bmc
frame_cap_free: depth 36
rank_lemma: mode bmc
rank_lemma: depth 1

[engines]
guarantee: smtbmc bitwuzla
frame: smtbmc bitwuzla
level: smtbmc bitwuzla
cover: smtbmc bitwuzla
guarantee_free: abc bmc3
frame_free: abc bmc3
frame_cap_free: abc bmc3
rank_lemma: smtbmc bitwuzla

[script]
guarantee: read_slang -D PROVE_GUARANTEE -D TRL_BUILD_FORMAL3 -D FORMAL -f trl_pack.f --top trl_formal_pack
frame: read_slang -D PROVE_FRAME -D TRL_BUILD_FORMAL3 -D FORMAL -f trl_pack.f --top trl_formal_pack
level: read_slang -D PROVE_LEVEL -D TRL_BUILD_FORMAL3 -D FORMAL -f trl_pack.f --top trl_formal_pack
cover: read_slang -D COVER -D TRL_BUILD_FORMAL3 -D FORMAL -f trl_pack.f --top trl_formal_pack
guarantee_free: read_slang -D PROVE_GUARANTEE -D FREE_STATE -D RANK_LEMMA -D TRL_BUILD_FORMAL3 -D FORMAL -f trl_pack.f --top trl_formal_pack
frame_free: read_slang -D PROVE_FRAME_ONCE -D FREE_STATE -D RANK_LEMMA -D TRL_BUILD_FORMAL3 -D FORMAL -f trl_pack.f --top trl_formal_pack
frame_cap_free: read_slang -D PROVE_FRAME_CAP -D FREE_STATE -D RANK_LEMMA -D TRL_BUILD_FORMAL3 -D FORMAL -f trl_pack.f --top trl_formal_pack
rank_lemma: read_slang -D PROVE_LEMMA -D TRL_BUILD_FORMAL3 -D FORMAL -f trl_pack.f --top trl_formal_pack
prep -top trl_formal_pack
guarantee_free: cutpoint w:u_dut.u_alloc.u_level.copy_q w:u_dut.u_alloc.u_start.copy_q
frame_free: cutpoint w:u_dut.u_alloc.u_level.copy_q w:u_dut.u_alloc.u_start.copy_q
frame_cap_free: cutpoint w:u_dut.u_alloc.u_level.copy_q w:u_dut.u_alloc.u_start.copy_q
# the frame parse reads out of range on a bad parse: lower the shifts here so abc sees no x
frame_free: techmap t:$shiftx t:$shift
frame_free: setundef -anyseq
frame_cap_free: techmap t:$shiftx t:$shift
frame_cap_free: setundef -anyseq

[files]
trl_pack.f
rtl/trl_pkg.sv
rtl/trl_timing_if.sv
rtl/trl_desc_if.sv
rtl/trl_health_if.sv
rtl/trl_tmr_reg.sv
rtl/trl_pack_alloc.sv
rtl/trl_pack_frame.sv
rtl/trl_pack_lane.sv
rtl/trl_pack.sv
dv/sva/trl_formal_props.sv
dv/formal/trl_formal_pack.sv
