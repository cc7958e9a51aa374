# read by the make of every Verilator build through MAKEFILES

# The test sequences of the top level were a third of its compiler time at the optimized
# level and a fraction of a percent of a run's time, so they are compiled unoptimized. The
# precompiled header was built at the optimized level, which the compiler refuses to mix,
# so these files read the plain header. The classes declared in the test module keep the
# level of the rest.
Vsim_pzl_test__%.o: override OPT_FAST = $(VL_TEST_OPT)
Vsim_pzl_test__%.o: override VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h
Vsim_pzl_test__03a%.o: override OPT_FAST = $(VL_OPT)
Vsim_pzl_test__03a%.o: override VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h.fast
