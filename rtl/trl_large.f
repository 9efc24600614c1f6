// Large build: 12 modules, 4 output lanes.
-f rtl/trl_common.f
-f rtl/trl_units.f
