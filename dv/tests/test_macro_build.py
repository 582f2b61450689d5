# =============================================================================
# test_macro_build.py  Directed flows on the RAM macro build
# =============================================================================

# The flows of test_flows, run with the RAM wrappers mapped onto the macro
# models that synthesis uses (KH_RAM_MACROS), so the macro mapping is
# simulated as well as synthesized. pyuvm registers each test under a name
# that starts with two underscores, which a star import skips.
import test_flows

globals().update({name: test for name, test in vars(test_flows).items()
                  if name.startswith("__") and not name.endswith("__")})
