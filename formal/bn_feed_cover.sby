# =============================================================================
# bn_feed_cover.sby : long-product feed, the proof's cases are reached
# =============================================================================

[options]
mode    cover
depth   18
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS lzp_pkg.sv lzp_bn_feed.sv bn_feed_fv.sv --top bn_feed_fv -G FvCover=1
prep -top bn_feed_fv

[files]
../rtl/lzp_pkg.sv
../rtl/lzp_bn_feed.sv
bn_feed_fv.sv
