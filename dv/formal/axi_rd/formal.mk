# Read master proof and its reach run

FORMAL_JOBS += formal-axi_rd

AXI_RD_FORMAL_DIR := $(BUILD_DIR)/formal/axi_rd

# The run fails unless every task ends as expected. Both tasks go in one call,
# and the + lets them share make's job slots, so the reach run overlaps the
# induction step of the proof.
.PHONY: formal-axi_rd
formal-axi_rd:
	@mkdir -p $(AXI_RD_FORMAL_DIR)
	+TMPDIR=/tmp sby -f --prefix $(AXI_RD_FORMAL_DIR)/axi_rd dv/formal/axi_rd/anm_axi_rd.sby prove reach

# The same proof at eight outstanding bursts, about ten minutes, kept out
# of the default proof list
AXI_RD_WIDE_DIR := $(BUILD_DIR)/formal/axi_rd_wide

.PHONY: formal-axi_rd-wide
formal-axi_rd-wide:
	@mkdir -p $(AXI_RD_WIDE_DIR)
	TMPDIR=/tmp sby -f -d $(AXI_RD_WIDE_DIR)/prove dv/formal/axi_rd/anm_axi_rd.sby prove_wide
	TMPDIR=/tmp sby -f -d $(AXI_RD_WIDE_DIR)/reach dv/formal/axi_rd/anm_axi_rd.sby reach_wide
