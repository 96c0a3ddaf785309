+incdir+rtl/include
rtl/cfg/formal/nhn_cfg_pkg.sv
-f rtl/nhn_common.f
