# =============================================================================
# mutant_m30.sby : planted bug M30, lane numbers of the original in range
# =============================================================================

[options]
mode    prove
timeout 540

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS lzp_pkg.sv lzp_gfpmul_array.sv lzp_gfpmul_mul64.sv lzp_gfpmul_mullo.sv lzp_gfpmul_final.sv lzp_gfpmul_long_pkg.sv lzp_gfpmul_long_context.sv lzp_gfpmul_long_lanes.sv lzp_gfpmul_long_acc.sv lzp_gfpmul_long_digit.sv lzp_gfpmul_long_final.sv lzp_gfpmul_long.sv lzp_gfpmul.sv mutant_m30_fv.sv --top mutant_m30_fv
prep -top mutant_m30_fv
flatten
opt_clean

[files]
../rtl/lzp_pkg.sv
../rtl/lzp_gfpmul_array.sv
../rtl/lzp_gfpmul_mul64.sv
../rtl/lzp_gfpmul_mullo.sv
../rtl/lzp_gfpmul_final.sv
../rtl/lzp_gfpmul_long_pkg.sv
../rtl/lzp_gfpmul_long_context.sv
../rtl/lzp_gfpmul_long_lanes.sv
../rtl/lzp_gfpmul_long_acc.sv
../rtl/lzp_gfpmul_long_digit.sv
../rtl/lzp_gfpmul_long_final.sv
../rtl/lzp_gfpmul_long.sv
../rtl/lzp_gfpmul.sv
mutant_m30_fv.sv
