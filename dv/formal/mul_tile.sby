# =============================================================================
# mul_tile.sby : 16x16 multiply tile, one tree level per task
# =============================================================================

[tasks]
rows
level1
level2
level3
level4
level5
level6

[options]
mode bmc
level1: depth 1
level2: depth 1
level3: depth 1
level4: depth 1
level5: depth 1
level6: depth 1
rows: depth 3
timeout 900

[engines]
smtbmc yices

[script]
rows: read_slang -D FORMAL --top fv_mul_tile -G TileW=16 -G Level=0 pri_mul_tile.sv fv_mul_tile.sv
level1: read_slang -D FORMAL --top fv_mul_tile -G TileW=16 -G Level=1 pri_mul_tile.sv fv_mul_tile.sv
level2: read_slang -D FORMAL --top fv_mul_tile -G TileW=16 -G Level=2 pri_mul_tile.sv fv_mul_tile.sv
level3: read_slang -D FORMAL --top fv_mul_tile -G TileW=16 -G Level=3 pri_mul_tile.sv fv_mul_tile.sv
level4: read_slang -D FORMAL --top fv_mul_tile -G TileW=16 -G Level=4 pri_mul_tile.sv fv_mul_tile.sv
level5: read_slang -D FORMAL --top fv_mul_tile -G TileW=16 -G Level=5 pri_mul_tile.sv fv_mul_tile.sv
level6: read_slang -D FORMAL --top fv_mul_tile -G TileW=16 -G Level=6 pri_mul_tile.sv fv_mul_tile.sv
prep -top fv_mul_tile
level1: cutpoint w:u_tile.g_level[0].rows
level2: cutpoint w:u_tile.g_level[1].rows
level3: cutpoint w:u_tile.g_level[2].rows
level4: cutpoint w:u_tile.g_level[3].rows
level5: cutpoint w:u_tile.g_level[4].rows
level6: cutpoint w:u_tile.g_level[5].rows

[files]
@ROOT@/rtl/pri_mul_tile.sv
@ROOT@/dv/formal/fv_mul_tile.sv
