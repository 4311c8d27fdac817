# Equivalence of the delivery stage of the RX parser with one of its mutants

[options]
splitnets off

[gold]
read_verilog -sv -I @ROOT@/rtl @ROOT@/rtl/mr_rx_deliver.v
read_verilog -sv -lib @ROOT@/rtl/mr_fifo.v
prep -top mr_rx_deliver
memory_map

[gate]
read_verilog -sv -I @ROOT@/rtl @GATE@
read_verilog -sv -lib @ROOT@/rtl/mr_fifo.v
prep -top mr_rx_deliver
memory_map

# Prove all matched nets in one partition. Every matched net is still a cut,
# so the check stays between registers without a start per bit.
[collect *]
group *

[strategy sat]
use sat
depth 1
