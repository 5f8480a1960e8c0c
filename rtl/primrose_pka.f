+incdir+rtl
rtl/pri_pkg.sv
rtl/pri_ecc_pkg.sv
rtl/pri_csr_axil.sv
rtl/pri_csr.sv
rtl/pri_dma_pkg.sv
rtl/pri_fifo.sv
rtl/pri_dma_unpack.sv
rtl/pri_dma_read.sv
rtl/pri_dma_pack.sv
rtl/pri_dma_write.sv
rtl/pri_dma.sv
rtl/pri_ram_1p.sv
rtl/pri_key_slot.sv
rtl/pri_key_xfer.sv
rtl/pri_key.sv
rtl/pri_opmem_bank.sv
rtl/pri_opmem.sv
rtl/pri_mont_pkg.sv
rtl/pri_mont_front_pkg.sv
rtl/pri_mul_tile.sv
rtl/pri_mul64.sv
rtl/pri_mont_lane.sv
rtl/pri_mont_column.sv
rtl/pri_mont_wide_add.sv
rtl/pri_mont_quotient.sv
rtl/pri_mont_half_file.sv
rtl/pri_mont_half_operands.sv
rtl/pri_mont_half_sums.sv
rtl/pri_mont_half_retire.sv
rtl/pri_mont_half_arrive.sv
rtl/pri_mont_half_written.sv
rtl/pri_mont_half_seq.sv
rtl/pri_mont_half_issue.sv
rtl/pri_mont_half_accum.sv
rtl/pri_mont_half_final.sv
rtl/pri_mont_half.sv
rtl/pri_mont_front_cmd.sv
rtl/pri_mont_front_read.sv
rtl/pri_mont_front_store.sv
rtl/pri_mont_front_write.sv
rtl/pri_mont.sv
rtl/pri_malu_pkg.sv
rtl/pri_malu_word.sv
rtl/pri_malu_sum.sv
rtl/pri_malu_arith.sv
rtl/pri_malu_read.sv
rtl/pri_malu_check.sv
rtl/pri_malu_store.sv
rtl/pri_malu.sv
rtl/pri_mexp_pkg.sv
rtl/pri_mexp_prog_pkg.sv
rtl/pri_mexp_cmd.sv
rtl/pri_mexp_addr.sv
rtl/pri_mexp_seq.sv
rtl/pri_mexp_ladder.sv
rtl/pri_mexp_priv_addr.sv
rtl/pri_mexp_priv.sv
rtl/pri_mexp.sv
rtl/pri_recode_pkg.sv
rtl/pri_recode_pool.sv
rtl/pri_recode_fill.sv
rtl/pri_recode_scan.sv
rtl/pri_recode_blind.sv
rtl/pri_recode.sv
rtl/pri_ecc_curves.sv
rtl/pri_ecc_rom_point.sv
rtl/pri_ecc_rom_verify.sv
rtl/pri_ecc_rom.sv
rtl/pri_ecc_scalar.sv
rtl/pri_ecc_shamir.sv
rtl/pri_ecc_slots.sv
rtl/pri_ecc_board.sv
rtl/pri_ecc_issue.sv
rtl/pri_ecc_copy.sv
rtl/pri_ecc_engine.sv
rtl/pri_ecc_writer.sv
rtl/pri_ecc.sv
rtl/pri_cmd_arb.sv
rtl/pri_guard.sv
rtl/pri_ring_pkg.sv
rtl/pri_ring_validate.sv
rtl/pri_ring_watchdog.sv
rtl/pri_ring_fetch.sv
rtl/pri_ring_sched.sv
rtl/pri_ring_load.sv
rtl/pri_ring_job.sv
rtl/pri_ring.sv
rtl/primrose_pka.sv
