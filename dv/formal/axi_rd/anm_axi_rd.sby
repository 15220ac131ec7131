# Read master proof at the harness sizes

[tasks]
prove proof
reach cover
prove_wide proof wide
reach_wide cover wide

[options]
# Unbounded, the harness invariants make depth 2 inductive
proof: mode prove
proof: depth 2
cover: mode cover
cover: depth 16
timeout 900

[engines]
proof: smtbmc bitwuzla
cover: smtbmc yices

[script]
~wide: read_slang -I rtl rtl/anm_fifo.v rtl/anm_ram_sp.v rtl/anm_ram_1r1w.v rtl/anm_axi_split.v rtl/anm_axi_rd_buf.v rtl/anm_axi_rd.v anm_axi_rd_formal.sv --top anm_axi_rd_formal
wide: read_slang -I rtl rtl/anm_fifo.v rtl/anm_ram_sp.v rtl/anm_ram_1r1w.v rtl/anm_axi_split.v rtl/anm_axi_rd_buf.v rtl/anm_axi_rd.v anm_axi_rd_formal.sv --top anm_axi_rd_formal -G MAXO=8 -G POOL0=8 -G POOL1=8
prep -top anm_axi_rd_formal

[files]
rtl/anm_defs.vh rtl/anm_defs.vh
rtl/anm_fifo.v rtl/anm_fifo.v
rtl/anm_ram_sp.v rtl/anm_ram_sp.v
rtl/anm_ram_1r1w.v rtl/anm_ram_1r1w.v
rtl/anm_axi_split.v rtl/anm_axi_split.v
rtl/anm_axi_rd_buf.v rtl/anm_axi_rd_buf.v
rtl/anm_axi_rd.v rtl/anm_axi_rd.v
anm_axi_rd_formal.sv dv/formal/axi_rd/anm_axi_rd_formal.sv
