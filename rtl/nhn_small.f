+incdir+rtl/include
rtl/cfg/small/nhn_cfg_pkg.sv
-f rtl/nhn_common.f
