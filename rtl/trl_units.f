// Units of trl_top, leaf modules first. Paths are relative to the repository root.
rtl/trl_secded_enc.sv
rtl/trl_secded_dec.sv
rtl/trl_regarray.sv
rtl/trl_regfile_pkg.sv
rtl/trl_regfile_field.sv
rtl/trl_regfile_read.sv
rtl/trl_fc.sv
rtl/trl_in_module.sv
rtl/trl_in.sv
rtl/trl_mac_requant.sv
rtl/trl_mac_l1.sv
rtl/trl_mac_l2.sv
rtl/trl_mac.sv
rtl/trl_fmt.sv
rtl/trl_pack_alloc.sv
rtl/trl_pack_frame.sv
rtl/trl_pack_lane.sv
rtl/trl_pack.sv
rtl/trl_ctx_scrub.sv
rtl/trl_ctx_clear.sv
rtl/trl_ctx_commit.sv
rtl/trl_ctx_acc.sv
rtl/trl_ctx.sv
rtl/trl_ctx_check.sv
rtl/trl_regfile.sv
rtl/trl_i2c_filter.sv
rtl/trl_i2c_target.sv
rtl/trl_i2c.sv
rtl/trl_health.sv
rtl/trl_top.sv
