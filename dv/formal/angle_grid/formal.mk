# Grid buffer ownership proof of the calibration unit and its reach runs

FORMAL_JOBS += formal-angle_grid

ANGLE_GRID_FORMAL_DIR := $(BUILD_DIR)/formal/angle_grid

# sby exits non-zero unless every task ends as expected. The + lets its tasks
# share make's job slots.
.PHONY: formal-angle_grid
formal-angle_grid:
	@mkdir -p $(ANGLE_GRID_FORMAL_DIR)
	+TMPDIR=/tmp sby -f --prefix $(ANGLE_GRID_FORMAL_DIR)/angle_grid dv/formal/angle_grid/angle_grid.sby reach_reuse reach_restart reach_overlap prove
