rtl/lzp_pkg.sv
rtl/lzp_seq_pkg.sv
rtl/lzp_dma_pkg.sv
rtl/lzp_ram_tiles.sv
rtl/lzp_ram_1r1w.sv
rtl/lzp_ram_1rw.sv
rtl/lzp_rf.sv
rtl/lzp_gf2mul_leaf.sv
rtl/lzp_gf2mul_kara192.sv
rtl/lzp_gf2mul_fold.sv
rtl/lzp_gf2mul.sv
rtl/lzp_gfpmul_array.sv
rtl/lzp_gfpmul_mul64.sv
rtl/lzp_gfpmul_mullo.sv
rtl/lzp_gfpmul_final.sv
rtl/lzp_gfpmul_long_pkg.sv
rtl/lzp_gfpmul_long_context.sv
rtl/lzp_gfpmul_long_lanes.sv
rtl/lzp_gfpmul_long_acc.sv
rtl/lzp_gfpmul_long_digit.sv
rtl/lzp_gfpmul_long_final.sv
rtl/lzp_gfpmul_long.sv
rtl/lzp_gfpmul.sv
rtl/lzp_alu_blocksum.sv
rtl/lzp_alu_blockcarry.sv
rtl/lzp_alu_leadone.sv
rtl/lzp_alu.sv
rtl/lzp_inv_gf2step.sv
rtl/lzp_inv_divstep.sv
rtl/lzp_inv.sv
rtl/lzp_rand.sv
rtl/lzp_keystore_load.sv
rtl/lzp_keystore_span.sv
rtl/lzp_keystore.sv
rtl/lzp_curvetab.sv
rtl/lzp_bn_groups.sv
rtl/lzp_bn_key.sv
rtl/lzp_bn_hazard.sv
rtl/lzp_bn_mem.sv
rtl/lzp_bn_exec.sv
rtl/lzp_bn_feed.sv
rtl/lzp_bn.sv
rtl/lzp_seq_rom_pkg.sv
rtl/lzp_seq_rom_curve.sv
rtl/lzp_seq_rom_shared.sv
rtl/lzp_seq_rom_binary.sv
rtl/lzp_seq_rom_prime.sv
rtl/lzp_seq_rom_sign.sv
rtl/lzp_seq_rom_verify.sv
rtl/lzp_seq_rom_mont.sv
rtl/lzp_seq_rom_long.sv
rtl/lzp_seq_rom.sv
rtl/lzp_seq_scalar.sv
rtl/lzp_seq_issue.sv
rtl/lzp_seq_ctrl.sv
rtl/lzp_seq_length.sv
rtl/lzp_seq.sv
rtl/lzp_dma_read.sv
rtl/lzp_dma_write.sv
rtl/lzp_dma_bn.sv
rtl/lzp_dma.sv
rtl/lzp_host_ring.sv
rtl/lzp_host_regs.sv
rtl/lzp_host.sv
rtl/lzp_top.sv
