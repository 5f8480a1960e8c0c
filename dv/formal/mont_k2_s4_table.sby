# =============================================================================
# mont_k2_s4_table.sby : table products, four digits in blocks of two
# =============================================================================

[options]
mode bmc
depth 80
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . --top fv_mont_core -G BlockDigits=2 -G Lanes=4 -G MaxDigits=4 -G Words=4 -G Mode=0 -G Other=0 -G DoneBound=78 -G TableProducts=1 @RTL_NAMES@ fv_mont_reference.sv fv_mont_core.sv
prep -top fv_mont_core
select -assert-count 4 t:$mul a:src=*pri_mont_lane.sv:* %i
cutpoint t:$mul a:src=*pri_mont_lane.sv:* %i

[files]
@ROOT@/rtl/pri_assert.svh
@RTL_FILES@
@ROOT@/dv/formal/fv_mont_reference.sv
@ROOT@/dv/formal/fv_mont_core.sv
