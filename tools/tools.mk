# Team tools behind make variables. Nothing outside this folder names them.

# SIMULATION
# $(SIM) FILES --top TOP --seed N runs at once and exits 1 on $error or a failed assertion.
# One thread a run: the test targets run many simulations side by side, and poppy's own
# threads cost about 15% more CPU for the same run with no gain in the wall time of a target.
SIM              ?= poppy sim --threads 1 --build-threads 1
# random start state for every register under the named module
SIM_RANDOM_STATE  = --two-state=random:$(1) --two-state-module $(2)
SIM_DEFINE        = -D$(1)
SIM_PARAM         = -G$(1)

# DPI LIBRARY
# poppy builds the C sources on its command line with cc -O1 in every run. A target that runs
# many simulations builds its C model once with the same flags and loads the library instead.
SIM_DPI_CFLAGS    = -O1 -fPIC -shared
SIM_DPI_LIB       = -sv_lib $(1)

# COMPILE CACHE
# The key follows the sources, defines and parameters, not the seed or plusargs. A run with a
# random start state gained nothing from it. poppy keeps no cache for a design that loads DPI
# code, as C sources or as a library, and its batch mode then compiles every row again.
SIM_CACHE         = --cache $(1)

# SYNTHESIS
SYNTH            ?= gatesyn
# structural check of the whole design: latches, loops, undriven and multiply driven nets
ELAB_CHECK        = $(SYNTH) lint --top $(1) --rules chip --no-latches -f $(2)

# EQUIVALENCE
EQUIV            ?= eqcheck

# PRESENCE
.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn eqcheck; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
