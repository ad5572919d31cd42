# shellcheck shell=bash
# sourced by the testbench run scripts

# The benches run for seconds and build for minutes, so the generated C++ is compiled for build
# time. The file grouping is fixed instead of following the job count, so a mutant copy yields the
# same C++ as the tree outside the mutated module and the compiler cache serves the rest.
build_options=(
  --output-groups 2
  -MAKEFLAGS OPT_FAST=-O1
  -MAKEFLAGS OPT_SLOW=-O0
  -MAKEFLAGS OPT_GLOBAL=-O1
)
