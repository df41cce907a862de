SBY ?= sby

FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_WRITER_JOBS := buf_writer_small buf_writer_large buf_writer_small_owner buf_writer_large_owner \
	buf_writer_small_arbiters buf_writer_large_arbiters buf_writer_small_owner_cover
FORMAL_JOBS := rx_ack_gen1 rx_ack_gen2 rx_ack_switch rx_ack_x2 rx_ack_x2_switch rx_ack_x2_small rx_ack_x2_seven \
	tx_replay_gen1 tx_replay_gen2 tx_replay_switch tx_replay_x2 tx_replay_x2_window \
	tx_replay_ecc_decode tx_replay_ecc_double \
	buf_arb_four_bank0 buf_arb_four_bank1 buf_arb_small buf_arb_large buf_slots_one_port buf_slots_port0_five buf_slots_small \
	$(FORMAL_WRITER_JOBS)
# run by make formal and not by make ci, whose time it would exceed
FORMAL_LONG_JOBS := tx_replay_x2_sixteen tx_replay_switch_sixteen
FORMAL_KNOWN := formal/known_failing.txt

# the longest jobs first, so that make ci ends on short ones
FORMAL_LONG := buf_arb_large buf_writer_large_owner buf_writer_large_arbiters buf_writer_large \
	buf_writer_small_owner buf_slots_small buf_writer_small_arbiters tx_replay_x2 tx_replay_switch tx_replay_gen2 \
	tx_replay_ecc_double buf_writer_small tx_replay_gen1
FORMAL_ORDER = $(filter $(FORMAL_JOBS),$(FORMAL_LONG)) $(filter-out $(FORMAL_LONG),$(FORMAL_JOBS))

FORMAL_RX_SRC := formal/lnh_rx_ack.sby formal/lnh_rx_ack_fv.sv formal/lnh_rx_ack_sva.sv $(RTL_DIR)/pkg/lnh_pkg.sv \
	$(RTL_DIR)/common/lnh_fifo.sv $(RTL_DIR)/link/lnh_rx_ack.sv
FORMAL_TX_SRC := formal/lnh_tx_replay.sby formal/lnh_secded_dec_flip.sv formal/lnh_secded_dec_fv.sv \
	formal/lnh_tx_replay_fv_pkg.sv formal/lnh_tx_replay_ref.sv \
	formal/lnh_tx_replay_fv.sv formal/lnh_tx_replay_sva.sv formal/lnh_tx_replay_window_fv.sv \
	formal/lnh_tx_replay_window_dec.sv $(RTL_DIR)/pkg/lnh_pkg.sv \
	$(RTL_DIR)/common/lnh_ram_1r1w.sv $(RTL_DIR)/common/lnh_tick_timer.sv $(RTL_DIR)/common/lnh_secded_pkg.sv $(RTL_DIR)/common/lnh_secded_enc.sv $(RTL_DIR)/common/lnh_secded_dec.sv \
	$(RTL_DIR)/link/lnh_tx_credit.sv $(RTL_DIR)/link/lnh_tx_hdr_buf.sv $(RTL_DIR)/link/lnh_tx_replay.sv
FORMAL_ARB_SRC := formal/lnh_buf_arb.sby formal/lnh_buf_arb_fv.sv formal/lnh_buf_arb_sva.sv \
	$(RTL_DIR)/common/lnh_rr_arb.sv $(RTL_DIR)/core/lnh_buf_arb.sv
FORMAL_SLOTS_SRC := formal/lnh_buf_slots.sby formal/lnh_buf_slots_fv.sv formal/lnh_buf_slots_sva.sv \
	$(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/core/lnh_buf_pkg.sv $(RTL_DIR)/core/lnh_buf_slots.sv
FORMAL_WRITER_SRC := formal/lnh_buf_writer.sby formal/lnh_buf_writer_fv.sv $(RTL_DIR)/pkg/lnh_pkg.sv \
	$(RTL_DIR)/core/lnh_buf_pkg.sv $(RTL_DIR)/common/lnh_fifo.sv $(RTL_DIR)/common/lnh_rr_arb.sv \
	$(RTL_DIR)/core/lnh_buf_arb.sv $(RTL_DIR)/core/lnh_buf_writer.sv

# $(call lnh_formal_result,job,status file): one line per job from the sby status and the known-failing list
define lnh_formal_result
status=$$(cat $(2) 2>/dev/null | head -n 1 | cut -d ' ' -f 1); \
	known=$$(grep -c "^$(1) " $(FORMAL_KNOWN) 2>/dev/null); \
	depth=$$(sed -n 's/^depth *//p' $(dir $(2))config.sby 2>/dev/null); \
	if grep -q '^mode *bmc' $(dir $(2))config.sby 2>/dev/null; then result="bounded to depth $$depth"; \
	elif grep -q '^mode *cover' $(dir $(2))config.sby 2>/dev/null; then result="every cover reached within depth $$depth"; \
	else result="proved unbounded"; fi; \
	if [ "$$status" = PASS ] && [ "$$known" = 0 ]; then echo "PASS formal-$(1): $$result"; \
	elif [ "$$status" = PASS ]; then echo "FAIL formal-$(1): passes but is listed in $(FORMAL_KNOWN)"; \
	elif [ "$$known" != 0 ]; then echo "KNOWN-FAIL formal-$(1): $${status:-no status}"; \
	else echo "FAIL formal-$(1): $${status:-no status}, see $(dir $(2))logfile.txt"; fi
endef

$(FORMAL_DIR)/rx_ack_%.line: $(FORMAL_RX_SRC)
	@mkdir -p $(FORMAL_DIR)
	-@cd formal && $(SBY) -f -d $(abspath $(FORMAL_DIR))/rx_ack_$* lnh_rx_ack.sby $* > /dev/null 2>&1
	@$(call lnh_formal_result,rx_ack_$*,$(FORMAL_DIR)/rx_ack_$*/status) > $@

$(FORMAL_DIR)/tx_replay_%.line: $(FORMAL_TX_SRC)
	@mkdir -p $(FORMAL_DIR)
	-@cd formal && $(SBY) -f -d $(abspath $(FORMAL_DIR))/tx_replay_$* lnh_tx_replay.sby $* > /dev/null 2>&1
	@$(call lnh_formal_result,tx_replay_$*,$(FORMAL_DIR)/tx_replay_$*/status) > $@

$(FORMAL_DIR)/buf_arb_%.line: $(FORMAL_ARB_SRC)
	@mkdir -p $(FORMAL_DIR)
	-@cd formal && $(SBY) -f -d $(abspath $(FORMAL_DIR))/buf_arb_$* lnh_buf_arb.sby $* > /dev/null 2>&1
	@$(call lnh_formal_result,buf_arb_$*,$(FORMAL_DIR)/buf_arb_$*/status) > $@

$(FORMAL_DIR)/buf_slots_%.line: $(FORMAL_SLOTS_SRC)
	@mkdir -p $(FORMAL_DIR)
	-@cd formal && $(SBY) -f -d $(abspath $(FORMAL_DIR))/buf_slots_$* lnh_buf_slots.sby $* > /dev/null 2>&1
	@$(call lnh_formal_result,buf_slots_$*,$(FORMAL_DIR)/buf_slots_$*/status) > $@

$(FORMAL_DIR)/buf_writer_%.line: $(FORMAL_WRITER_SRC)
	@mkdir -p $(FORMAL_DIR)
	-@cd formal && $(SBY) -f -d $(abspath $(FORMAL_DIR))/buf_writer_$* lnh_buf_writer.sby $* > /dev/null 2>&1
	@$(call lnh_formal_result,buf_writer_$*,$(FORMAL_DIR)/buf_writer_$*/status) > $@

# the large build can take longer than the 600 s of the other slot jobs, so it runs on its own
.PHONY: formal-buf_slots_large
formal-buf_slots_large:
	@command -v $(SBY) > /dev/null || { echo "FAIL formal-buf_slots_large: $(SBY) not found"; exit 1; }
	@rm -f $(FORMAL_DIR)/buf_slots_large.line
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(FORMAL_DIR)/buf_slots_large.line
	@cat $(FORMAL_DIR)/buf_slots_large.line; grep -q '^PASS' $(FORMAL_DIR)/buf_slots_large.line

# the single-error job of lnh_tx_replay can take longer than a job of make ci may, so it runs on its own
.PHONY: formal-tx_replay_ecc_single
formal-tx_replay_ecc_single:
	@command -v $(SBY) > /dev/null || { echo "FAIL formal-tx_replay_ecc_single: $(SBY) not found"; exit 1; }
	@rm -f $(FORMAL_DIR)/tx_replay_ecc_single.line
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(FORMAL_DIR)/tx_replay_ecc_single.line
	@cat $(FORMAL_DIR)/tx_replay_ecc_single.line; grep -q '^PASS' $(FORMAL_DIR)/tx_replay_ecc_single.line

# each full proof of the sixteen-entry buffer took about 7.5 CPU minutes, so they are kept out of make ci
.PHONY: formal-tx_replay_sixteen
formal-tx_replay_sixteen:
	@command -v $(SBY) > /dev/null || { echo "FAIL formal-tx_replay_sixteen: $(SBY) not found"; exit 1; }
	@rm -f $(addprefix $(FORMAL_DIR)/,$(addsuffix .line,$(FORMAL_LONG_JOBS)))
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j2 \
		$(addprefix $(FORMAL_DIR)/,$(addsuffix .line,$(FORMAL_LONG_JOBS)))
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-report FORMAL_REPORT_JOBS="$(FORMAL_LONG_JOBS)"

# the line queue jobs are bounded to depth 30, see doc/formal.rst (Pool writer line queue)
.PHONY: formal-buf_writer
formal-buf_writer:
	@command -v $(SBY) > /dev/null || { echo "FAIL formal-buf_writer: $(SBY) not found"; exit 1; }
	@rm -f $(addprefix $(FORMAL_DIR)/,$(addsuffix .line,$(FORMAL_WRITER_JOBS)))
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j2 \
		$(addprefix $(FORMAL_DIR)/,$(addsuffix .line,$(FORMAL_WRITER_JOBS)))
	@status=0; \
	for job in $(FORMAL_WRITER_JOBS); do \
		line=$$(cat $(FORMAL_DIR)/$$job.line 2>/dev/null); \
		echo "$${line:-FAIL formal-$$job: no result}"; \
		case "$$line" in PASS*) ;; *) status=1 ;; esac; \
	done; \
	exit $$status

.PHONY: formal
formal:
	@command -v $(SBY) > /dev/null || { echo "FAIL formal: $(SBY) not found"; exit 1; }
	@rm -f $(addprefix $(FORMAL_DIR)/,$(addsuffix .line,$(FORMAL_JOBS) $(FORMAL_LONG_JOBS)))
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j2 \
		$(addprefix $(FORMAL_DIR)/,$(addsuffix .line,$(FORMAL_LONG_JOBS) $(FORMAL_JOBS)))
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-report \
		FORMAL_REPORT_JOBS="$(FORMAL_JOBS) $(FORMAL_LONG_JOBS)"

# one line per job, also the formal part of make ci
FORMAL_REPORT_JOBS ?= $(FORMAL_JOBS)
.PHONY: formal-report
formal-report:
	@status=0; \
	for job in $(FORMAL_REPORT_JOBS); do \
		line=$$(cat $(FORMAL_DIR)/$$job.line 2>/dev/null); \
		echo "$${line:-FAIL formal-$$job: no result}"; \
		case "$$line" in PASS*|KNOWN-FAIL*) ;; *) status=1 ;; esac; \
	done; \
	exit $$status
