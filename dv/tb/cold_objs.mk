# Extra rules for the generated top-level testbench makefile
#
# gcc needs over 15 minutes at -O2 for the single function that holds the test program, a
# coroutine Verilator cannot split, while it runs only once per test. Every generated file
# with a function over 50,000 lines is compiled like the start-up code, at OPT_SLOW.

HF_COLD_LINES := 50000
HF_COLD_OBJS := $(shell awk -v limit=$(HF_COLD_LINES) \
  '/^[A-Za-z].*\(.*\) \{$$/ { start = FNR } /^}/ { if (FNR - start > limit) print FILENAME }' \
  $(VM_PREFIX)*.cpp | sort -u | sed 's/\.cpp$$/.o/')

$(HF_COLD_OBJS): private override OPT_FAST := $(OPT_SLOW)
$(HF_COLD_OBJS): private override VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(HF_COLD_OBJS): $(VK_PCH_H).slow.gch
