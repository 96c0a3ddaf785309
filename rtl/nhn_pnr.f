+incdir+rtl/include
rtl/cfg/pnr/nhn_cfg_pkg.sv
-f rtl/nhn_common.f
