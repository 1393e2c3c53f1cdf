# ============================================================================
# large_files.mk : optimization levels of the coverage models
# ============================================================================

# Generated files are compiled at -O1 in place of Verilator's -Os. On tb_top
# that took the build from 1,369 s to 528 s of processor time, and its tests
# did not run slower.
%.o: OPT_FAST = -O1
%.gch: OPT_FAST = -O1

# Verilator inlines every task of a module testbench into one coroutine, and
# GCC at -Os spends minutes to tens of minutes on such a file (47 MB for
# tb_train). Files over 5 MB are compiled at -O0 instead. That cut the build
# of tb_hsd_dll_ctl, whose two such files were 8 and 10 MB, from 807 s to
# 166 s of processor time, while its tests took 222 s in place of 194 s. Its
# coroutine has since grown to 58 MB, which takes about 150 s at -O0.
# Make reads this file through the MAKEFILES variable, so it does not change
# Verilator's arguments.
LARGE_OBJECTS := $(notdir $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +5M)))

$(LARGE_OBJECTS): OPT_FAST = -O0

# The precompiled header was built at the usual level, and GCC refuses it at
# another, so these files include the plain header.
$(LARGE_OBJECTS): VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h
