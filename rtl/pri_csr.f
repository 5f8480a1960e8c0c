+incdir+rtl
rtl/pri_pkg.sv
rtl/pri_csr_axil.sv
rtl/pri_csr.sv
