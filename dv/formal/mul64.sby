# =============================================================================
# mul64.sby : 64-bit lane multiplier, tiles cut, one part per task
# =============================================================================

[tasks]
pack
stage2_level1
stage2_level2
stage2_level3
stage2_level4
stage3_level1
stage3_level2
registers

[options]
mode bmc
pack: depth 1
stage2_level1: depth 1
stage2_level2: depth 1
stage2_level3: depth 1
stage2_level4: depth 1
stage3_level1: depth 1
stage3_level2: depth 1
registers: depth 6
timeout 1800

[engines]
smtbmc yices

[script]
pack: read_slang -D FORMAL --top fv_mul64 -G Stage=1 -G Level=1 pri_mul_tile.sv pri_mul64.sv fv_mul64.sv
stage2_level1: read_slang -D FORMAL --top fv_mul64 -G Stage=2 -G Level=1 pri_mul_tile.sv pri_mul64.sv fv_mul64.sv
stage2_level2: read_slang -D FORMAL --top fv_mul64 -G Stage=2 -G Level=2 pri_mul_tile.sv pri_mul64.sv fv_mul64.sv
stage2_level3: read_slang -D FORMAL --top fv_mul64 -G Stage=2 -G Level=3 pri_mul_tile.sv pri_mul64.sv fv_mul64.sv
stage2_level4: read_slang -D FORMAL --top fv_mul64 -G Stage=2 -G Level=4 pri_mul_tile.sv pri_mul64.sv fv_mul64.sv
stage3_level1: read_slang -D FORMAL --top fv_mul64 -G Stage=3 -G Level=1 pri_mul_tile.sv pri_mul64.sv fv_mul64.sv
stage3_level2: read_slang -D FORMAL --top fv_mul64 -G Stage=3 -G Level=2 pri_mul_tile.sv pri_mul64.sv fv_mul64.sv
registers: read_slang -D FORMAL --top fv_mul64 -G Stage=4 -G Level=1 pri_mul_tile.sv pri_mul64.sv fv_mul64.sv
prep -top fv_mul64
pack: cutpoint w:u_mul.tile_sum w:u_mul.tile_carry
stage2_level1: cutpoint w:u_mul.g_level2[0].rows
stage2_level2: cutpoint w:u_mul.g_level2[1].rows
stage2_level3: cutpoint w:u_mul.g_level2[2].rows
stage2_level4: cutpoint w:u_mul.g_level2[3].rows
stage3_level1: cutpoint w:u_mul.g_level3[0].rows
stage3_level2: cutpoint w:u_mul.g_level3[1].rows
registers: cutpoint w:u_mul.g_level2[4].rows w:u_mul.g_level3[2].rows

[files]
@ROOT@/rtl/pri_mul_tile.sv
@ROOT@/rtl/pri_mul64.sv
@ROOT@/dv/formal/fv_mul64.sv
