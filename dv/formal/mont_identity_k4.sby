# =============================================================================
# mont_identity_k4.sby : proof reference identity, four-digit blocks, five-digit moduli
# =============================================================================

[options]
mode bmc
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_mont_identity -G BlockDigits=4 -G Words=5 fv_mont_reference.sv fv_mont_identity.sv
prep -top fv_mont_identity

[files]
@ROOT@/dv/formal/fv_mont_reference.sv
@ROOT@/dv/formal/fv_mont_identity.sv
