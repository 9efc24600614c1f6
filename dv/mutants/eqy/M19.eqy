# M19 (trl_ctx_check bias range check on row 8 as well): equivalence of the original and the mutant.
# Row 8's parameter-word bits 8..31 are in the zero mask, so a bias-field sign error there already
# sets zero_err; the range-check nets are left unmatched so one partition sees the data, the row
# and both checks.
[gold]
read_slang gold/rtl/trl_pkg.sv gold/rtl/trl_tmr_reg.sv gold/rtl/trl_ctx_check.sv --top trl_ctx_check -D SYNTHESIS
prep -top trl_ctx_check
flatten

[gate]
read_slang gate/rtl/trl_pkg.sv gate/rtl/trl_tmr_reg.sv gate/rtl/trl_ctx_check.sv --top trl_ctx_check -D SYNTHESIS
prep -top trl_ctx_check
flatten

[match trl_ctx_check]
gold-nomatch bias_err
gold-nomatch bias_out
gold-nomatch zero_err
gold-nomatch zero_mask

# every bit of a net in one partition: about 60 partitions instead of 1,531 one-bit ones
[collect trl_ctx_check]
join *

[strategy sat]
use sat
depth 5
