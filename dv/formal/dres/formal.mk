# Resolve store proof and its reach runs

FORMAL_JOBS += formal-dres

DRES_FORMAL_DIR := $(BUILD_DIR)/formal/dres

# sby exits non-zero unless every task ends as expected. The + lets its tasks
# share make's job slots.
.PHONY: formal-dres
formal-dres:
	@mkdir -p $(DRES_FORMAL_DIR)
	+sby -f --prefix $(DRES_FORMAL_DIR)/dres dv/formal/dres/dres.sby prove reach_list reach_table
