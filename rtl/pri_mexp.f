+incdir+rtl
rtl/pri_pkg.sv
rtl/pri_mexp_pkg.sv
rtl/pri_mexp_prog_pkg.sv
rtl/pri_mexp_cmd.sv
rtl/pri_mexp_addr.sv
rtl/pri_mexp_seq.sv
rtl/pri_mexp_ladder.sv
rtl/pri_mexp_priv_addr.sv
rtl/pri_mexp_priv.sv
rtl/pri_mexp.sv
