# Marks RSA_CRT and DH as built, so the slot and random-word paths of the
# ring run before those opcodes join the product configuration. Their
# random-word needs become those of the largest curve jobs (21 and 10
# words), so the pool reservation is tested at the sizes that matter.
/^ *OP_RSA_CRT: begin$/a\
        info.supported = 1'b1;
/^ *OP_DH: begin$/a\
        info.supported = 1'b1;
/^ *OP_RSA_CRT: begin$/,/^ *end$/s/info.entropy_words = 6'd2;/info.entropy_words = 6'd21;/
/^ *OP_DH: begin$/,/^ *end$/s/info.entropy_words = 6'd1;/info.entropy_words = 6'd10;/
