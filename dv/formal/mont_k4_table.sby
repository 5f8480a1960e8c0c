# =============================================================================
# mont_k4_table.sby : table products, four-digit blocks, bounded to depth 45
# =============================================================================

[options]
mode bmc
depth 45
timeout 2400

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . --top fv_mont_core -G BlockDigits=4 -G Lanes=8 -G MaxDigits=8 -G Words=5 -G Mode=0 -G Other=0 -G DoneBound=74 -G TableProducts=1 @RTL_NAMES@ fv_mont_reference.sv fv_mont_core.sv
prep -top fv_mont_core
select -assert-count 8 t:$mul a:src=*pri_mont_lane.sv:* %i
cutpoint t:$mul a:src=*pri_mont_lane.sv:* %i

[files]
@ROOT@/rtl/pri_assert.svh
@RTL_FILES@
@ROOT@/dv/formal/fv_mont_reference.sv
@ROOT@/dv/formal/fv_mont_core.sv
