# Equivalence of the atomic unit with one of its mutants

[options]
splitnets off

[gold]
read_verilog -sv -I @ROOT@/rtl @ROOT@/rtl/mr_atomic.v @ROOT@/rtl/mr_fifo.v
read_verilog -sv -lib @ROOT@/rtl/mr_ram_1r1w.v
prep -flatten -top mr_atomic
memory_map

[gate]
read_verilog -sv -I @ROOT@/rtl @GATE@ @ROOT@/rtl/mr_fifo.v
read_verilog -sv -lib @ROOT@/rtl/mr_ram_1r1w.v
prep -flatten -top mr_atomic
memory_map

# Match ports, registers and the cache's pins alone, so that each partition is
# the logic between registers. The queue is flattened because its ready input
# is the issue strobe, which must stay inside the partitions.
[match *]
nodefault
gold-match clk
gold-match rst
gold-match s_atom_*
gold-match m_rd_*
gold-match m_wr_*
gold-match cache_rd_*
gold-match frame_busy
gold-match atomic_idle
gold-match cnt_mem_error
gold-match *_reg*
gold-match u_queue.*
gold-match cache_rd_data
gold-match u_*

[strategy sat]
use sat
depth 1
