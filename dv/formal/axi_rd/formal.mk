# Read master proof: no beat lost, duplicated or reordered, burst limit kept

FORMAL_JOBS += formal-axi_rd

AXI_RD_FORMAL_DIR := $(BUILD_DIR)/formal/axi_rd

.PHONY: formal-axi_rd
formal-axi_rd:
	@mkdir -p $(AXI_RD_FORMAL_DIR)
	TMPDIR=/tmp sby -f -d $(AXI_RD_FORMAL_DIR)/prove dv/formal/axi_rd/anm_axi_rd.sby prove
	TMPDIR=/tmp sby -f -d $(AXI_RD_FORMAL_DIR)/reach dv/formal/axi_rd/anm_axi_rd.sby reach
