// Small build: 4 modules, 2 output lanes.
+define+TRL_BUILD_SMALL
-f rtl/trl_common.f
-f rtl/trl_units.f
