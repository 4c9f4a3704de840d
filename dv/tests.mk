# Test list, included by the top-level Makefile
#
# Add a test with one line:
#
#   TESTS += <name>
#
# By default the bench is the directory dv/unit/<name>/ or dv/tests/<name>/.
# It holds tb.f, a Verilator file list whose paths are relative to tb.f,
# and the top module tb_<directory name>. A test passes only when it exits
# with status 0 and prints a line that is exactly TEST PASSED. A crash, a
# missing binary, the line TEST FAILED, WATCHDOG, %Error or %Fatal in its
# output, or the wall-clock limit is a failure.
#
# Optional settings for a test:
#
#   BENCH_<name>   := dv/tests/<dir>   run another bench (for example with other plusargs)
#   TOP_<name>     := <module>         top module, default tb_<bench directory name>
#   VFLAGS_<name>  := -G<PARAM>=<v>    extra Verilator build flags; gives the test its own binary
#   ARGS_<name>    := +<plusarg>       run-time plusargs
#   SEED_<name>    := <n>              seed, default 1
#   TIMEOUT_<name> := <s>              wall-clock limit in seconds, default 600
#
# A test that fails and cannot be fixed yet goes into dv/known_failing.txt
# with its reason; it still runs and is reported.

# Common primitives
TESTS += common
