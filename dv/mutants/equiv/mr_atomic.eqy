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

# Leave the free context, its flag and the issue strobe unmatched, so that
# they stay inside one partition, where issue implies a free context. The
# queue is flattened because issue is its ready input. The strobe bits are
# copies of one bit, whose aliases the two designs name differently.
[match *]
gold-nomatch free_ctx
gold-nomatch free_any
gold-nomatch issue
gold-nomatch u_queue.m_ready
gold-nomatch w_strb

[strategy sat]
use sat
depth 1
