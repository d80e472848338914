# Reset value of arrive_complete_q in kac_rob

# Run from a folder in which gold links to the repository and gate to a copy with the fault
# applied, as dv/mutants/run.sh sets it up.

# Read the unit at 32 slots
[gold]
read_slang -D SYNTHESIS -I gold/rtl --top kac_rob gold/rtl/kac_pkg.sv gold/rtl/kac_clkgate.sv gold/rtl/kac_rf_1r1w.sv gold/rtl/kac_rob.sv
prep -top kac_rob
flatten
memory_map
# Move the gated cache flops onto the ungated clock with an enable, because the proof steps one global clock
formalff -declockgate

[gate]
read_slang -D SYNTHESIS -I gate/rtl --top kac_rob gate/rtl/kac_pkg.sv gate/rtl/kac_clkgate.sv gate/rtl/kac_rf_1r1w.sv gate/rtl/kac_rob.sv
prep -top kac_rob
flatten
memory_map
formalff -declockgate

# Match the ports and every register but arrive_q and arrive_complete_q. Each cache entry is then
# proved equal over time from reset, with both arrive registers inside its partition.
[match *]
nodefault
gold-match clk_i,rst_ni,alloc_i,commit_epoch_i,slot_avail_o,slot_tail_o,wr_i,res_valid_o,res_ready_i,res_tag_o,res_o,drain_epoch_o
gold-match head_q,tail_q,complete_q
gold-match /g_cache\[[01]\]\.(info|result)_q/
gold-match /u_(info|result)_rf\.(mem\[[0-9]+\]|rdata_q)/

# One partition per register, and one per register file
[collect *]
group /u_info_rf\.mem.*/
group /u_result_rf\.mem.*/
join *

# Induction first, then PDR where induction leaves a partition open
[strategy induction]
use sby
engine smtbmc yices
depth 3

[strategy pdr]
use sby
engine abc pdr
