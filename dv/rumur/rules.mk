MODEL_DIR := $(BUILD_DIR)/model
MODEL_RUMUR := rumur --deadlock-detection stuck --threads 2
MODEL_CC := cc -O2 -mcx16
MODEL_LIMIT := 300

MODEL_GEN1 := SEQ_MOD=8 CLASSES=1
MODEL_GEN2 := SEQ_MOD=16 CLASSES=2

# one direction of port 0 filling its sequence window, see doc/protocol_model.rst (Window runs)
MODEL_WINDOW := FAR_HEADERS=0 HELD_LIMIT=0 COPY_HITS=false FLIGHT=2
MODEL_X2_WINDOW := $(MODEL_GEN2) $(MODEL_WINDOW) HEADERS=16 MAX_CREDIT=7 FAR_TYPE1=7 FAR_TYPE2=7 \
	NEAR_TYPE1=0 NEAR_TYPE2=0 SLOTS=40
MODEL_GEN1_WINDOW := $(MODEL_GEN1) $(MODEL_WINDOW) HEADERS=8 MAX_CREDIT=4 GEN1_BUFFERS=4 FAULTS=4 SLOTS=24

# $(call lnh_model,name,source,constant settings)
define lnh_model
.PHONY: model-$(1)
model-$(1):
	@command -v rumur > /dev/null || { echo "FAIL model-$(1): rumur is not installed (apt-get install -y rumur)"; exit 1; }
	@mkdir -p $(MODEL_DIR)
	@cp $(2) $(MODEL_DIR)/$(1).m; \
	for setting in $(3); do \
		name=$$$${setting%=*}; value=$$$${setting#*=}; \
		sed -i "s/^  $$$$name : .*;/  $$$$name : $$$$value;/" $(MODEL_DIR)/$(1).m; \
		grep -q "^  $$$$name : $$$$value;" $(MODEL_DIR)/$(1).m \
			|| { echo "FAIL model-$(1): constant $$$$name not found in $(2)"; exit 1; }; \
	done
	@$(MODEL_RUMUR) --output $(MODEL_DIR)/$(1).c $(MODEL_DIR)/$(1).m > $(MODEL_DIR)/$(1).build.log 2>&1 \
		|| { echo "FAIL model-$(1): rumur error, see $(MODEL_DIR)/$(1).build.log"; exit 1; }
	@$(MODEL_CC) -o $(MODEL_DIR)/$(1) $(MODEL_DIR)/$(1).c -lpthread >> $(MODEL_DIR)/$(1).build.log 2>&1 \
		|| { echo "FAIL model-$(1): compile error, see $(MODEL_DIR)/$(1).build.log"; exit 1; }
	@start=$$$$(date +%s); \
	timeout $(MODEL_LIMIT) $(MODEL_DIR)/$(1) > $(MODEL_DIR)/$(1).log 2>&1; status=$$$$?; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	states=$$$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $(MODEL_DIR)/$(1).log); \
	if [ $$$$status -eq 124 ]; then \
		echo "FAIL model-$(1): did not finish in $(MODEL_LIMIT) s"; exit 1; \
	elif [ $$$$status -ne 0 ] || ! grep -q "No error found" $(MODEL_DIR)/$(1).log || [ -z "$$$$states" ]; then \
		echo "FAIL model-$(1): see $(MODEL_DIR)/$(1).log"; exit 1; \
	else \
		echo "PASS model-$(1): $$$$states states in $$$$seconds s"; \
	fi
endef

MODELS := lnh_link_gen1 lnh_link_gen2 lnh_link_x2_window lnh_link_gen1_window lnh_replay_pipe_gen1 \
	lnh_replay_pipe_gen2 lnh_lpm

# the message model carries two headers per direction, see doc/protocol_model.rst
$(eval $(call lnh_model,lnh_link_gen1,dv/rumur/lnh_link.m,$(MODEL_GEN1) HEADERS=2))
$(eval $(call lnh_model,lnh_link_gen2,dv/rumur/lnh_link.m,$(MODEL_GEN2) HEADERS=2))
$(eval $(call lnh_model,lnh_link_x2_window,dv/rumur/lnh_link.m,$(MODEL_X2_WINDOW)))
$(eval $(call lnh_model,lnh_link_gen1_window,dv/rumur/lnh_link.m,$(MODEL_GEN1_WINDOW)))
$(eval $(call lnh_model,lnh_replay_pipe_gen1,dv/rumur/lnh_replay_pipe.m,$(MODEL_GEN1) CAPACITY=7))
$(eval $(call lnh_model,lnh_replay_pipe_gen2,dv/rumur/lnh_replay_pipe.m,$(MODEL_GEN2) CAPACITY=8))
$(eval $(call lnh_model,lnh_lpm,dv/rumur/lnh_lpm.m,FAULTS=1))

# one model at a time, each on two threads
.PHONY: model-rumur
model-rumur:
	@status=0; \
	for name in $(MODELS); do \
		$(MAKE) --no-print-directory model-$$name || status=1; \
	done; \
	exit $$status

model: model-rumur
