# Row buffer slot ownership proof and its reach check

FORMAL_JOBS += formal-rowbuf

ROWBUF_FORMAL_DIR := $(BUILD_DIR)/formal/rowbuf

.PHONY: formal-rowbuf
formal-rowbuf:
	@mkdir -p $(ROWBUF_FORMAL_DIR)
	TMPDIR=/tmp sby -f -d $(ROWBUF_FORMAL_DIR)/prove dv/formal/rowbuf/rowbuf.sby prove
	TMPDIR=/tmp sby -f -d $(ROWBUF_FORMAL_DIR)/reach dv/formal/rowbuf/rowbuf.sby reach
