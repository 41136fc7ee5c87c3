# Murphi models of the link replay protocol, outside CI

MODEL_DIR := $(BUILD)/link_model
MODEL_SRC := dv/link/protocol
MODEL_CFLAGS := -O2 -mcx16
MODEL_TIMEOUT ?= 600
RUMUR ?= rumur
RUMUR_FLAGS := --pack-state off --deadlock-detection stuttering

# Each run is one model with some of its constants changed. The sizes are
# explained in dv/link/protocol/README.rst.
MODEL_RUNS := msg-small-sel msg-small-gbn msg-tx4-rx2 msg-tx4-rx4 msg-progress msg-lone-sel msg-lone-gbn \
  msg-lone-detect pipe-beats2 pipe-beats3

MODEL_SMALL := FLIT_COUNT=3 TX_FLITS=2 RX_FLITS=2 START_SEQ=15 LINE_DEPTH=1 OLD_FLITS=1 RX_PENDING=2 \
  CHECK_PROGRESS=false

model_file.msg-small-sel := link_msg
model_set.msg-small-sel := $(MODEL_SMALL) REPLAY_MODES=1

model_file.msg-small-gbn := link_msg
model_set.msg-small-gbn := $(MODEL_SMALL) REPLAY_MODES=0

model_file.msg-tx4-rx2 := link_msg
model_set.msg-tx4-rx2 := FLIT_COUNT=3 TX_FLITS=4 RX_FLITS=2 START_SEQ=14 LINE_DEPTH=1 OLD_FLITS=0 \
  RX_PENDING=1 CHECK_PROGRESS=false

model_file.msg-tx4-rx4 := link_msg
model_set.msg-tx4-rx4 := FLIT_COUNT=3 TX_FLITS=4 RX_FLITS=4 START_SEQ=14 LINE_DEPTH=1 OLD_FLITS=0 \
  RX_PENDING=1 CHECK_PROGRESS=false

model_file.msg-progress := link_msg
model_set.msg-progress := FLIT_COUNT=3 TX_FLITS=2 RX_FLITS=2 START_SEQ=15 LINE_DEPTH=1 OLD_FLITS=1 \
  RX_PENDING=1 STRAY_CLAIMS=false CHECK_PROGRESS=true

MODEL_LONE := FLIT_COUNT=3 TX_FLITS=2 RX_FLITS=2 START_SEQ=15 LINE_DEPTH=1 OLD_FLITS=1 RX_PENDING=1 \
  STRAY_CLAIMS=false CHECK_PROGRESS=false LONE_RESETS=true LONE_RESET_OF_FIRST_UP=true \
  ROUND_TRIP_HOLD_OFF=true SKEWED_RESETS=true

model_file.msg-lone-sel := link_msg
model_set.msg-lone-sel := $(MODEL_LONE) REPLAY_MODES=1

model_file.msg-lone-gbn := link_msg
model_set.msg-lone-gbn := $(MODEL_LONE) REPLAY_MODES=0

model_file.msg-lone-detect := link_msg
model_set.msg-lone-detect := FLIT_COUNT=2 TX_FLITS=2 RX_FLITS=2 START_SEQ=15 LINE_DEPTH=1 OLD_FLITS=1 \
  RX_PENDING=1 STRAY_CLAIMS=false CHECK_PROGRESS=false LONE_RESETS=true LONE_RESET_OF_FIRST_UP=true \
  ROUND_TRIP_HOLD_OFF=true SKEWED_RESETS=true CHECK_DETECTION=true

model_file.pipe-beats2 := link_rx_pipe
model_set.pipe-beats2 := FLIT_BEATS=2

model_file.pipe-beats3 := link_rx_pipe
model_set.pipe-beats3 := FLIT_BEATS=3

.PHONY: model model-tools $(addprefix model-,$(MODEL_RUNS))

# One run at a time, because each verifier uses every core
model: model-tools
	@status=0; failed=0; \
	for run in $(MODEL_RUNS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) model-$$run || { status=1; failed=$$((failed + 1)); }; \
	done; \
	echo "model: $$(( $(words $(MODEL_RUNS)) - failed )) of $(words $(MODEL_RUNS)) runs passed"; \
	exit $$status

# Installed the way CI installs system packages
model-tools:
	@command -v $(RUMUR) > /dev/null || { \
	  if [ "$$(id -u)" -eq 0 ]; then sudo=; else sudo=sudo; fi; \
	  $$sudo apt-get update && \
	  $$sudo env DEBIAN_FRONTEND=noninteractive apt-get install -y --no-install-recommends rumur; }
	@command -v $(RUMUR) > /dev/null || { echo "model: rumur is not installed"; exit 1; }

# The verifier exits 0 only when it explored every state without an error
$(addprefix model-,$(MODEL_RUNS)): model-%: model-tools
	@mkdir -p $(MODEL_DIR)
	@sed $(foreach setting,$(model_set.$*),-e 's/^  $(word 1,$(subst =, ,$(setting))): .*;/  $(subst =,: ,$(setting));/') \
	  $(MODEL_SRC)/$(model_file.$*).m > $(MODEL_DIR)/$*.m
	@for setting in $(model_set.$*); do \
	  grep -q "^  $${setting%%=*}: $${setting#*=};" $(MODEL_DIR)/$*.m \
	    || { echo "model-$*: no constant $${setting%%=*} in $(model_file.$*).m"; exit 1; }; \
	done
	@$(RUMUR) $(RUMUR_FLAGS) --quiet --output $(MODEL_DIR)/$*.c $(MODEL_DIR)/$*.m
	@$(CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	@log=$(MODEL_DIR)/$*.log; status=0; start=$$SECONDS; \
	timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$* > $$log 2>&1 || status=$$?; \
	seconds=$$((SECONDS - start)); \
	summary=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $$log | tail -n 1 | sed -E 's/^[[:space:]]+//; s/ in [0-9]+s\.$$//'); \
	if [ $$status -eq 124 ]; then \
	  echo "model-$*: FAIL, timed out after $(MODEL_TIMEOUT) s"; exit 1; \
	elif [ $$status -ne 0 ] || ! grep -q 'No error found' $$log; then \
	  grep -A 3 'error trace for the error' $$log | tail -n 2 || true; \
	  echo "model-$*: FAIL after $$seconds s, trace in $$log"; exit 1; \
	else \
	  echo "model-$*: PASS, $${summary:-no summary}, $$seconds s"; \
	fi
