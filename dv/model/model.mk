MODEL_OUT   ?= $(BUILD_DIR)/model
RUMUR_FLAGS := --deadlock-detection stuck --threads 2
MODEL_CC    := cc -std=c11 -O2 -mcx16
MODEL_FIXES := elk_msg:FIX_COMMITTED_COMBINE elk_msg:FIX_FLUSH_SQUASHED_ONLY \
               elk_msg:FIX_PENDING_COUNT elk_msg:FIX_GATHER_BEFORE_STORE \
               elk_msg:FIX_COMMITTED_BIT elk_msg:FIX_CLOSE_ON_WAIT \
               elk_msg:FIX_WAIT_CLEAR_ON_ACK elk_msg:FIX_OLDER_ONLY \
               elk_msg:FIX_TAG_AFTER_BEATS elk_tagpipe:FIX_GRANT_CMT_BYPASS \
               elk_tagpipe:FIX_FLUSH_SEES_CMT elk_tagpipe:FIX_QUEUED_ZERO \
               elk_claim:FIX_FENCE_BEFORE_CLAIM elk_claim:FIX_ONE_ENGINE \
               elk_claim:FIX_COPY_BEFORE_ENTRY elk_claim:FIX_UPDATE_ORDER \
               elk_claim:FIX_INVALIDATE_BEFORE_DONE elk_claim:FIX_INVALIDATE_CANCELS_WALK \
               elk_claim:FIX_GATHER_AFTER_CLAIM elk_claim:FIX_HEAD_AT_FIRST_UPDATE

model:
	mkdir -p $(MODEL_OUT)
	set -e; for m in elk_msg elk_tagpipe elk_claim; do \
	  rumur $(RUMUR_FLAGS) -o $(MODEL_OUT)/$$m.c dv/model/$$m.m; \
	  $(MODEL_CC) -o $(MODEL_OUT)/$$m $(MODEL_OUT)/$$m.c -lpthread; \
	  $(MODEL_OUT)/$$m > $(MODEL_OUT)/$$m.log 2>&1 || { echo "FAIL $$m"; exit 1; }; \
	  echo "PASS $$m"; \
	done
	sed "s/^\(  WAIT_BEFORE_QUEUE *: *\)false;/\1true;/" dv/model/elk_msg.m > $(MODEL_OUT)/elk_msg_wait_before_queue.m
	rumur $(RUMUR_FLAGS) -o $(MODEL_OUT)/elk_msg_wait_before_queue.c $(MODEL_OUT)/elk_msg_wait_before_queue.m
	$(MODEL_CC) -o $(MODEL_OUT)/elk_msg_wait_before_queue $(MODEL_OUT)/elk_msg_wait_before_queue.c -lpthread
	$(MODEL_OUT)/elk_msg_wait_before_queue > $(MODEL_OUT)/elk_msg_wait_before_queue.log 2>&1 || { echo "FAIL elk_msg WAIT_BEFORE_QUEUE"; exit 1; }
	echo "PASS elk_msg WAIT_BEFORE_QUEUE"
	set -e; for f in $(MODEL_FIXES); do \
	  m=$${f%%:*}; s=$${f##*:}; v=$(MODEL_OUT)/$${m}_$$s; \
	  sed "s/^\(  $$s *: *\)true;/\1false;/" dv/model/$$m.m > $$v.m; \
	  grep -q "^  $$s *: *false;" $$v.m; \
	  rumur $(RUMUR_FLAGS) -o $$v.c $$v.m; \
	  $(MODEL_CC) -o $$v $$v.c -lpthread; \
	  if $$v > $$v.log 2>&1 || ! grep -qE 'failed|deadlock|violated' $$v.log; then \
	    echo "FAIL $$m $$s: no counterexample"; exit 1; \
	  fi; \
	  echo "PASS $$m $$s: $$(grep -m1 -E 'failed|deadlock|violated' $$v.log | sed 's/^[[:space:]]*//')"; \
	done
