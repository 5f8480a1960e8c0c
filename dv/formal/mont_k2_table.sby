# =============================================================================
# mont_k2_table.sby : table products beside a free context 1
# =============================================================================

[options]
mode bmc
depth 92
timeout 7200

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . --top fv_mont_core -G BlockDigits=2 -G Lanes=4 -G MaxDigits=12 -G Words=3 -G Mode=0 -G Other=1 -G DoneBound=90 -G TableProducts=1 @RTL_NAMES@ fv_mont_reference.sv fv_mont_core.sv
prep -top fv_mont_core
select -assert-count 4 t:$mul a:src=*pri_mont_lane.sv:* %i
cutpoint t:$mul a:src=*pri_mont_lane.sv:* %i

[files]
@ROOT@/rtl/pri_assert.svh
@RTL_FILES@
@ROOT@/dv/formal/fv_mont_reference.sv
@ROOT@/dv/formal/fv_mont_core.sv
