rtl/lzp_pkg.sv
rtl/lzp_ram_1r1w.sv
rtl/lzp_ram_1rw.sv
rtl/lzp_rf.sv
rtl/lzp_gf2mul.sv
rtl/lzp_gfpmul.sv
rtl/lzp_alu.sv
rtl/lzp_inv.sv
rtl/lzp_rand.sv
rtl/lzp_keystore.sv
rtl/lzp_curvetab.sv
rtl/lzp_seq.sv
rtl/lzp_dma.sv
rtl/lzp_host.sv
rtl/lzp_top.sv
