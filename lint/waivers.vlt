// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// The assertions' disable iff reads rst_ni synchronously beside its use as the
// asynchronous reset. The assertions are not built for synthesis.
lint_off -rule SYNCASYNCNET

// Package constants are shared with the register header and the testbenches,
// and not every one of them is read by the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/lzp_pkg.sv"

// The macro choice is read only in the synthesis build.
lint_off -rule UNUSEDPARAM -file "*rtl/lzp_ram_1r1w.sv" -match "*UseMacro*"
lint_off -rule UNUSEDPARAM -file "*rtl/lzp_ram_1rw.sv" -match "*UseMacro*"

// Every unit takes the configuration struct, and the entropy unit needs none of
// its counts.
lint_off -rule UNUSEDPARAM -file "*rtl/lzp_rand.sv" -match "*Cfg*"
lint_off -rule UNUSEDPARAM -file "*rtl/lzp_bn_exec.sv" -match "*Cfg*"
lint_off -rule UNUSEDPARAM -file "*rtl/lzp_bn_feed.sv" -match "*Cfg*"
lint_off -rule UNUSEDPARAM -file "*rtl/lzp_bn_key.sv" -match "*Cfg*"

// The dispatch request and the curve parameters are broadcast to every unit,
// and each unit reads only the fields that its operations use.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzp_rand.sv" -match "*req_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzp_rand.sv" -match "*curve_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzp_keystore.sv" -match "*req_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzp_curvetab.sv" -match "*req_i*"

// The key streams of lzp_bn have no partner in lzp_top on this tree.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzp_top.sv" -match "*bn_k*"

// Port lists of the ASAP7 macros, whose bodies are the macros themselves.
lint_off -file "*syn/macros/*"

// In the synthesis build the RAM wrappers hold no state of their own to reset,
// and the macro columns are wider than the word, so the top bits go unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzp_ram_1r1w.sv" -match "*rst_ni*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzp_ram_1rw.sv" -match "*rst_ni*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzp_ram_tiles.sv" -match "*rd_data_pad*"

// The secure load's hold on its slot is read only by the assertions.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzp_keystore.sv" -match "*load_held*"
