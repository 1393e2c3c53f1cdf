# ============================================================================
# large_files.mk : lower optimization for very large generated C++ files
# ============================================================================

# Verilator inlines every task of a module testbench into one coroutine, and
# GCC at -Os spends tens of minutes on such a file (47 MB for tb_train). Files
# over 20 MB are compiled at -O0 instead. Make reads this file through the
# MAKEFILES variable, so it does not change Verilator's arguments.
LARGE_OBJECTS := $(notdir $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +20M)))

$(LARGE_OBJECTS): OPT_FAST = -O0

# The precompiled header was built at the usual level, and GCC refuses it at
# another, so these files include the plain header.
$(LARGE_OBJECTS): VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h
