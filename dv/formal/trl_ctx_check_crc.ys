# ctx_check_crc: miter of trl_ctx_check's row update (crc_d, take on, start 0) against the bitwise
# CRC-32 of trl_formal_crc_ref, written as a combinational AIGER for ABC.
read_slang -D TRL_BUILD_FORMAL3 -D FORMAL -f trl_ctx.f trl_ctx_check.sv trl_formal_crc_check.sv --top trl_formal_crc_check
read_slang -f trl_ctx.f trl_formal_crc_ref.sv --top trl_formal_crc_ref
proc
opt_clean
cd trl_formal_crc_check
expose -input w:u_dut.crc_q
rename u_dut.crc_q crc_i
# the row's partial-sum register: Q taken from D, so crc_d sees the row of this cycle
expose -evert-dff w:u_dut.crc_part_q %ci1 t:$dff %i
connect -set u_dut.crc_part_q.q u_dut.crc_part_q.d
delete -port w:u_dut.crc_part_q.*
# the voted take bit overridden: Yosys reports the voter's driver conflict, resolved to the constant
connect -set take 1'1
cd ..
opt_clean -purge
miter -equiv -flatten trl_formal_crc_check trl_formal_crc_ref miter
hierarchy -top miter
opt -fast
techmap
opt -fast
aigmap
opt_clean -purge  # drop the gold./gate. aliases of the inputs: write_aiger takes them as undriven
stat
write_aiger miter.aig
