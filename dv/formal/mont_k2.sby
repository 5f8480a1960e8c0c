# =============================================================================
# mont_k2.sby : half engine, two-digit blocks, three-digit moduli
# =============================================================================

[options]
mode bmc
depth 122
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . --top fv_mont_core -G BlockDigits=2 -G Lanes=4 -G MaxDigits=4 -G Words=3 -G DoneBound=120 pri_mont_pkg.sv pri_mul_tile.sv pri_mul64.sv pri_mont_lane.sv pri_mont_column.sv pri_mont_quotient.sv pri_mont_wide_add.sv pri_mont_half_file.sv pri_mont_half_seq.sv pri_mont_half_issue.sv pri_mont_half_accum.sv pri_mont_half_final.sv pri_mont_half.sv fv_mont_core.sv
prep -top fv_mont_core

[files]
../../rtl/pri_assert.svh
../../rtl/pri_mont_pkg.sv
../../rtl/pri_mul_tile.sv
../../rtl/pri_mul64.sv
../../rtl/pri_mont_lane.sv
../../rtl/pri_mont_column.sv
../../rtl/pri_mont_quotient.sv
../../rtl/pri_mont_wide_add.sv
../../rtl/pri_mont_half_file.sv
../../rtl/pri_mont_half_seq.sv
../../rtl/pri_mont_half_issue.sv
../../rtl/pri_mont_half_accum.sv
../../rtl/pri_mont_half_final.sv
../../rtl/pri_mont_half.sv
fv_mont_core.sv
