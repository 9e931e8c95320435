# ============================================================================
# perf_rows.mk  Streamed-row rates of one core on the top level
# ============================================================================
# One TMATMUL on core 0 per case, M = 256 streamed MXINT8 rows of IN0, IN1
# stationary, MXINT8 output, operands loaded into the gbuf before it runs.
# The cases are written by dv/model/gen_row_cases.py. Each must match the
# model bit for bit, and its rate is the streamed rows over the busy count
# of the core's array (engine 5). The runs take the optimized build and are
# not in the CI lists.
ROWS_N     := 32 64 128 256
ROWS_CASES := $(foreach n,$(ROWS_N),rows_k4_i8i4_n$(n) rows_k4_i8i4_init_n$(n) \
                rows_k5_i8i4_n$(n) rows_k5_i8i4_init_n$(n) rows_k2_i8i8_n$(n) \
                rows_k2_i8i4_n$(n))

.PHONY: perf-rows

# Rate, busy and stall counts of the array and the PPA of core 0. The
# testbench prints the counters in hexadecimal ('h1d5).
define rows_line
awk -v name=$(1) ' \
  function hex(text,   value, i) { value = 0; text = tolower(text); \
    for (i = 1; i <= length(text); i++) value = 16 * value + index("0123456789abcdef", substr(text, i, 1)) - 1; \
    return value } \
  /^NOTE rate engine 5:/ { rows = $$5; busy = $$8 } \
  /^NOTE counters:/ { line = $$0; sub(/.*stall /, "", line); sub(/^[^h]*h/, "", line); \
                      gsub(/[^0-9a-fA-F,]/, "", line); \
                      split(line, stall, ","); array = hex(stall[6]); ppa = hex(stall[7]) } \
  END { if (busy == "" || array == "") { print "ROWS " name " no counter lines"; exit 1 } \
        printf "ROWS %-24s rows %6d  array busy %6d  rate %.4f  array stall %5d  PPA stall %5d\n", \
               name, rows, busy, rows / busy, array, ppa }' $(2)
endef

# Every case runs before the target fails
perf-rows: $(TOP_FAST_BIN)
	@status=0; for name in $(ROWS_CASES); do \
	  $(RUN) $$name $(BUILD)/logs/$$name.log pass \
	    $(TOP_FAST_BIN) +case=$(CASES_DIR)/$$name +mode=normal +verilator+seed+1 || status=1; \
	done; \
	for name in $(ROWS_CASES); do $(call rows_line,$$name,$(BUILD)/logs/$$name.log) || status=1; done; \
	exit $$status

perf-rows-%: $(TOP_FAST_BIN)
	@$(RUN) $* $(BUILD)/logs/$*.log pass \
	  $(TOP_FAST_BIN) +case=$(CASES_DIR)/$* +mode=normal +verilator+seed+1; \
	  status=$$?; $(call rows_line,$*,$(BUILD)/logs/$*.log) || status=1; exit $$status
