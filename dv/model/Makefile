# Reference model build and self-test

BUILD ?= ../../build/model
CC ?= gcc
CFLAGS ?= -O2 -g -std=c99 -Wall -Wextra
CPPFLAGS += -I../../sw
CTX_TABLES := ../../sw/scp_ctx_tables.h
MODEL_SOURCES := scp_mem.c scp_coder.c scp_quant.c scp_trellis.c scp_syntax.c scp_frame.c scp_check.c scp_synth.c \
	scp_table.c scp_unit.c scp_ctx_class.c scp_picture.c scp_lossless.c

.PHONY: all test table rd trellis-check ts-check ctx-tables ctx-measure lossless-k cap-share clean

all: $(BUILD)/libscp_model.a

$(BUILD)/%.o: %.c scp_internal.h scp_model.h scp_cost_table.h $(CTX_TABLES) | $(BUILD)
	$(CC) $(CPPFLAGS) $(CFLAGS) -c $< -o $@

$(BUILD)/libscp_model.a: $(MODEL_SOURCES:%.c=$(BUILD)/%.o)
	$(AR) rcs $@ $^

$(BUILD)/scp_selftest: $(BUILD)/scp_selftest.o $(BUILD)/libscp_model.a
	$(CC) $(CFLAGS) $^ -o $@ -lm

test: $(BUILD)/scp_selftest $(BUILD)/trellis_check $(BUILD)/ts_check
	$(BUILD)/scp_selftest
	$(MAKE) trellis-check
	$(MAKE) ts-check

$(BUILD)/table_gen: $(BUILD)/table_gen.o $(BUILD)/libscp_model.a
	$(CC) $(CFLAGS) $^ -o $@ -lm

# Regenerate the default context table from the model's own frames
table: $(BUILD)/table_gen
	$(BUILD)/table_gen > scp_table.c.new
	mv scp_table.c.new scp_table.c

$(BUILD)/ctx_class_gen: $(BUILD)/ctx_class_gen.o $(BUILD)/libscp_model.a
	$(CC) $(CFLAGS) $^ -o $@ -lm

# Regenerate the per-class tables that firmware loads, beside the register header
ctx-tables: $(BUILD)/ctx_class_gen
	$(BUILD)/ctx_class_gen > $(CTX_TABLES).new
	mv $(CTX_TABLES).new $(CTX_TABLES)

# Bytes on frames the tables were not made from, class tables against one table
ctx-measure: $(BUILD)/ctx_class_gen
	$(BUILD)/ctx_class_gen measure

$(BUILD)/rd_measure: $(BUILD)/rd_measure.o $(BUILD)/libscp_model.a
	$(CC) $(CFLAGS) $^ -o $@ -lm

# Rate-distortion figures of the trellis, outside CI. RD_FLAGS="--lambda N" scales both
# trellises' lambda by N/256 for a design attempt.
RD_FLAGS ?=
rd: $(BUILD)/rd_measure
	$(BUILD)/rd_measure $(RD_FLAGS) ../tests/cases/rd.txt

$(BUILD)/lossless_k: $(BUILD)/lossless_k.o $(BUILD)/libscp_model.a
	$(CC) $(CFLAGS) $^ -o $@ -lm

# Bits of the synthetic lossless tiles for every k, and the recommended k per bit depth
lossless-k: $(BUILD)/lossless_k
	$(BUILD)/lossless_k

$(BUILD)/trellis_check: $(BUILD)/trellis_check.o $(BUILD)/libscp_model.a
	$(CC) $(CFLAGS) $^ -o $@ -lm

# The integer trellis against a second implementation, both shadow kinds
trellis-check: $(BUILD)/trellis_check
	$(BUILD)/trellis_check 300 2 | python3 trellis_check.py
	$(BUILD)/trellis_check 300 3 | python3 trellis_check.py

$(BUILD)/ts_check: $(BUILD)/ts_check.o $(BUILD)/libscp_model.a
	$(CC) $(CFLAGS) $^ -o $@ -lm

# Transform-skip tiles against a second implementation, default and random tables, lossy and lossless
ts-check: $(BUILD)/ts_check
	$(BUILD)/ts_check 300 2 | python3 ts_check.py
	$(BUILD)/ts_check 300 3 | python3 ts_check.py
	$(BUILD)/ts_check 300 4 lossless | python3 ts_check.py
	$(BUILD)/ts_check 300 5 lossless | python3 ts_check.py

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)

$(BUILD)/cap_share: $(BUILD)/cap_share.o $(BUILD)/libscp_model.a
	$(CC) $(CFLAGS) $^ -o $@ -lm

# Cap share at which uneven lossless tiles stay lossless, and title-card QP, under the earlier
# and the present reserve rules
cap-share: $(BUILD)/cap_share
	$(BUILD)/cap_share
