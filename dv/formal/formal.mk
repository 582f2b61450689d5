# =============================================================================
# formal.mk  Formal proofs of the units at small sizes
# =============================================================================

FORMAL_SBY     := $(sort $(wildcard dv/formal/*.sby))
FORMAL_JOBS    ?= 8
FORMAL_TIMEOUT ?= 420
FORMAL_OUT     := $(or $(BUILD),build)/formal
FORMAL_LINK    := $(sort $(wildcard dv/formal/kh_fv_link_*.sby))

.PHONY: formal formal-link

# One line per property, and a failure on any property not proved
formal:
	@mkdir -p $(FORMAL_OUT)
	python3 dv/formal/run_formal.py --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT) \
	  --out $(FORMAL_OUT) --table $(FORMAL_OUT)/results.rst $(FORMAL_SBY)

# The link proofs alone, passed on the same rule
formal-link:
	@mkdir -p $(FORMAL_OUT)/link
	python3 dv/formal/run_formal.py --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT) \
	  --out $(FORMAL_OUT)/link $(FORMAL_LINK)
