+incdir+rtl/include
rtl/cfg/large/nhn_cfg_pkg.sv
-f rtl/nhn_common.f
