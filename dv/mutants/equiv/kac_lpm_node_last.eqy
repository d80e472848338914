# Reset value of last_q in kac_lpm_node

# Run from a folder in which gold links to the repository and gate to a copy with the fault
# applied, as dv/mutants/run.sh sets it up.

# Read the unit at 2,048 and 512 node words
[gold]
read_slang -D SYNTHESIS -I gold/rtl --top kac_lpm_node_sizes gold/rtl/kac_lpm_pkg.sv gold/rtl/kac_lpm_node.sv gold/dv/mutants/equiv/kac_lpm_node_sizes.sv
prep -top kac_lpm_node_sizes
flatten

[gate]
read_slang -D SYNTHESIS -I gate/rtl --top kac_lpm_node_sizes gate/rtl/kac_lpm_pkg.sv gate/rtl/kac_lpm_node.sv gate/dv/mutants/equiv/kac_lpm_node_sizes.sv
prep -top kac_lpm_node_sizes
flatten

# Match the ports only, so that last_q and valid_q are proved through the step outputs over time
[match *]
nodefault
gold-match clk_i,rst_ni,read_i,node_i,key_addr_i,step_full_o,step_reduced_o

# Keep the outputs in one partition, because the step outputs feed each other inside the unit
[collect *]
group step_full_o,step_reduced_o

[strategy pdr]
use sby
engine abc pdr
