# =============================================================================
# mont_half_issue.ys : half issue unit against the release RTL
# =============================================================================

# The 64-bit lane multiply is the same file on both sides. It is cut out of
# both designs, so its inputs are compared as outputs and its product enters
# both as the same input.
write_file mul64_box.sv <<EOT
(* blackbox *)
module pri_mul64 (
    input  logic         clk_i,
    input  logic [ 63:0] a_i,
    input  logic [ 63:0] b_i,
    output logic [127:0] p_o
);
endmodule
EOT

# Release RTL
read_slang -D PRI_NO_ASSERT -I gold/rtl --top pri_mont_half_issue \
  gold/rtl/pri_pkg.sv gold/rtl/pri_mont_pkg.sv mul64_box.sv \
  gold/rtl/pri_mont_lane.sv gold/rtl/pri_mont_half_issue.sv
hierarchy -top pri_mont_half_issue
proc
flatten
expose -evert t:pri_mul64
opt_clean
rename pri_mont_half_issue gold
design -stash gold

# Revised RTL
read_slang -D PRI_NO_ASSERT -I gate/rtl --top pri_mont_half_issue \
  gate/rtl/pri_pkg.sv gate/rtl/pri_mont_pkg.sv mul64_box.sv \
  gate/rtl/pri_mont_lane.sv gate/rtl/pri_mont_half_issue.sv
hierarchy -top pri_mont_half_issue
proc
flatten
expose -evert t:pri_mul64
opt_clean
rename pri_mont_half_issue gate
design -stash gate

# Signals of the same name are matched, and cells of the same type on
# matched inputs are merged first. Every other match is then proved by one
# induction that assumes all matches in the steps before.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_induct -seq 2
equiv_status -assert
