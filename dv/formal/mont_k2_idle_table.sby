# =============================================================================
# mont_k2_idle_table.sby : half engine against the reference, table products
# =============================================================================

[options]
mode bmc
depth 64
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . --top fv_mont_core -G BlockDigits=2 -G Lanes=4 -G MaxDigits=4 -G Words=3 -G Mode=0 -G Other=0 -G DoneBound=62 -G TableProducts=1 @RTL_NAMES@ fv_mont_reference.sv fv_mont_core.sv
prep -top fv_mont_core
select -assert-count 4 t:$mul a:src=*pri_mont_lane.sv:* %i
cutpoint t:$mul a:src=*pri_mont_lane.sv:* %i

[files]
@ROOT@/rtl/pri_assert.svh
@RTL_FILES@
@ROOT@/dv/formal/fv_mont_reference.sv
@ROOT@/dv/formal/fv_mont_core.sv
