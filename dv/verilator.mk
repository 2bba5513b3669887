# Verilator builds of the testbenches
# The C++ is compiled without optimization, because these runs are short and the compiler
# would take most of their time.
VERILATOR_TB := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
