# =============================================================================
# mont_lane.sby : narrow-digit lane multiply, unbounded
# =============================================================================

[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . --top fv_mont_lane -G DigitW=4 pri_mont_pkg.sv pri_mont_lane.sv fv_mont_lane.sv
prep -top fv_mont_lane

[files]
@ROOT@/rtl/pri_mont_pkg.sv
@ROOT@/rtl/pri_mont_lane.sv
@ROOT@/dv/formal/fv_mont_lane.sv
