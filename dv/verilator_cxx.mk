# C++ compiler of the top-level testbench builds (dv/run_tests.py --cxx clang++): read after
# Verilator's generated makefile (-MAKEFLAGS "-f <this file>"), it swaps the g++ that Verilator was
# configured with for clang++, which compiles and runs these models faster (doc/coverage.rst, CI time).
CXX = clang++
LINK = clang++

# Verilator's configure-time flags are g++'s; these are the ones its configure picks for clang
CFG_CXXFLAGS_COROUTINES = -std=c++20
CFG_CXXFLAGS_PCH_I = -include-pch
CFG_GCH_IF_CLANG = .gch
CFG_CXXFLAGS_NO_UNUSED = -faligned-new -fbracket-depth=4096 -fcf-protection=none -Qunused-arguments \
  -Wno-bool-operation -Wno-c++11-narrowing -Wno-constant-logical-operand -Wno-non-pod-varargs \
  -Wno-parentheses-equality -Wno-shadow -Wno-sign-compare -Wno-tautological-bitwise-compare \
  -Wno-tautological-compare -Wno-uninitialized -Wno-unused-but-set-parameter \
  -Wno-unused-but-set-variable -Wno-unused-parameter -Wno-unused-variable
