# protocol models in rumur, included by the top-level Makefile

MODEL_DIR := model
MODEL_BUILD ?= $(BUILD)/model
MODEL_CHECK := $(MODEL_DIR)/check.sh $(MODEL_BUILD)

.PHONY: model model-negative

model:
	$(MODEL_CHECK) message $(MODEL_DIR)/bi_message.m pass
	$(MODEL_CHECK) message_reset $(MODEL_DIR)/bi_message.m pass RESET_LIMIT=1 ACK_IN_FLIGHT=false
	$(MODEL_CHECK) lane $(MODEL_DIR)/bi_lane.m pass

# each run must find a counterexample
model-negative:
	$(MODEL_CHECK) message_held_ack $(MODEL_DIR)/bi_message.m fail HOST_RULE=1
	$(MODEL_CHECK) message_kept_write $(MODEL_DIR)/bi_message.m fail HOST_RULE=2
	$(MODEL_CHECK) message_write_miss $(MODEL_DIR)/bi_message.m fail HOST_RULE=3
	$(MODEL_CHECK) lane_no_filter_bypass $(MODEL_DIR)/bi_lane.m fail FILTER_BYPASS=false
	$(MODEL_CHECK) lane_no_haz_forward $(MODEL_DIR)/bi_lane.m fail HAZ_FORWARD=false
	$(MODEL_CHECK) lane_no_reinject_check $(MODEL_DIR)/bi_lane.m fail REINJECT_TRACKER_CHECK=false
	$(MODEL_CHECK) lane_parked_quota $(MODEL_DIR)/bi_lane.m fail QUOTA_RESERVATION=false
