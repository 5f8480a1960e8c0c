# =============================================================================
# mont_identity_k2_s4.sby : proof reference identity, two-digit blocks, four-digit moduli
# =============================================================================

[options]
mode bmc
depth 1
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fv_mont_identity -G BlockDigits=2 -G Words=4 fv_mont_reference.sv fv_mont_identity.sv
prep -top fv_mont_identity

[files]
@ROOT@/dv/formal/fv_mont_reference.sv
@ROOT@/dv/formal/fv_mont_identity.sv
