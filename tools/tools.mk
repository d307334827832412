# =============================================================================
# tools.mk : commands of the team's tools
# =============================================================================

# simulation: Poppy by default, Verilator for coverage and as a second check
SIMULATOR      ?= poppy
SIM_poppy      := poppy verilate
SIM_verilator  := verilator
SIM            := $(SIM_$(SIMULATOR))
SIM_FLAGS      := --cc --exe --build -j 4 --assert --x-assign unique --x-initial unique \
                  -Wno-fatal -Wno-lint -Wno-style -O2 -CFLAGS "-O2 -std=c++17" --quiet-exit

# lint
VERILATOR_LINT := verilator --lint-only -Wall --timing
SLANG          := slang --strict-driver-checking

# synthesis, elaboration checks and equivalence
GATESYN        := gatesyn
GATESYN_LINT   := gatesyn lint --rules chip --no-latches
LAYPNR         := laypnr
EQCHECK        := eqcheck
