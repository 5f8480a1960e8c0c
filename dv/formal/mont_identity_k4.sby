# =============================================================================
# mont_identity_k4.sby : reference identity at four-digit blocks, first block given
# =============================================================================

[options]
mode bmc
depth 1
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_mont_identity -G BlockDigits=4 -G Words=5 -G FirstExact=1 fv_mont_reference.sv fv_mont_identity.sv
prep -top fv_mont_identity

[files]
@ROOT@/dv/formal/fv_mont_reference.sv
@ROOT@/dv/formal/fv_mont_identity.sv
