# =============================================================================
# bn_feed.sby : long-product feed, every fetch of A served in time
# =============================================================================

[options]
mode    prove
depth   4
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS lzp_pkg.sv lzp_bn_feed.sv bn_feed_fv.sv --top bn_feed_fv
prep -top bn_feed_fv

[files]
../rtl/lzp_pkg.sv
../rtl/lzp_bn_feed.sv
bn_feed_fv.sv
