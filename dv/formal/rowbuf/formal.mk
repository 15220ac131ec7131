# Row buffer proof

FORMAL_JOBS += formal-rowbuf

ROWBUF_FORMAL_DIR := $(BUILD_DIR)/formal/rowbuf

# sby exits non-zero unless every task ends as expected. The + lets its tasks
# share make's job slots.
.PHONY: formal-rowbuf
formal-rowbuf:
	@mkdir -p $(ROWBUF_FORMAL_DIR)
	+TMPDIR=/tmp sby -f --prefix $(ROWBUF_FORMAL_DIR)/rowbuf dv/formal/rowbuf/rowbuf.sby prove reach_frame reach_restart reach_blank
