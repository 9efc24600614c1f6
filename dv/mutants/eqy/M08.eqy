# M08 (trl_mac_l2 idle-lane segment constant): equivalence of the original and the mutant.
[gold]
read_slang gold/rtl/trl_pkg.sv gold/rtl/trl_mac_requant.sv gold/rtl/trl_mac_l2.sv --top trl_mac_l2 -D SYNTHESIS
prep -top trl_mac_l2
flatten

[gate]
read_slang gate/rtl/trl_pkg.sv gate/rtl/trl_mac_requant.sv gate/rtl/trl_mac_l2.sv --top trl_mac_l2 -D SYNTHESIS
prep -top trl_mac_l2
flatten

[strategy sat]
use sat
depth 5
