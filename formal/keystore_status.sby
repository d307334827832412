# =============================================================================
# keystore_status.sby : keystore status outputs free of key data
# =============================================================================

[options]
mode    prove
depth   4
timeout 540

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS lzp_pkg.sv lzp_ram_tiles.sv lzp_ram_1rw.sv lzp_keystore_load.sv lzp_keystore_span.sv lzp_keystore.sv keystore_status_fv.sv --top keystore_status_fv
prep -top keystore_status_fv

[files]
../rtl/lzp_pkg.sv
../rtl/lzp_ram_tiles.sv
../rtl/lzp_ram_1rw.sv
../rtl/lzp_keystore_load.sv
../rtl/lzp_keystore_span.sv
../rtl/lzp_keystore.sv
keystore_status_fv.sv
