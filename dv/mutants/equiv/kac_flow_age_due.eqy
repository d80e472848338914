# Reset value of due_q in kac_flow_age

# Run from a folder in which gold links to the repository and gate to a copy with the fault
# applied, as dv/mutants/run.sh sets it up.

# Read the aging unit at 16 buckets behind the update engine's init_done register
[gold]
read_slang -D SYNTHESIS -I gold/rtl --top kac_flow_age_env gold/rtl/kac_pkg.sv gold/rtl/kac_flow_pkg.sv gold/rtl/kac_clkgate.sv gold/rtl/kac_flow_age.sv gold/dv/mutants/equiv/kac_flow_age_env.sv
prep -top kac_flow_age_env
flatten
memory_map
# Move the gated queue flops onto the ungated clock with an enable, because the proof steps one global clock
formalff -declockgate

[gate]
read_slang -D SYNTHESIS -I gate/rtl --top kac_flow_age_env gate/rtl/kac_pkg.sv gate/rtl/kac_flow_pkg.sv gate/rtl/kac_clkgate.sv gate/rtl/kac_flow_age.sv gate/dv/mutants/equiv/kac_flow_age_env.sv
prep -top kac_flow_age_env
flatten
memory_map
formalff -declockgate

# Match every register of the same name but due_q and the environment's init_done_q, which are
# proved together over time from reset: init_done_q holds aging off in the first cycle, and that
# clears due_q whatever its reset value
[match *]
gold-nomatch u_age.due_q
gold-nomatch init_done_q
gold-nomatch u_age.init_done_i
gold-nomatch u_age.enabled

# One partition for each wide group of bits, to keep the proof short
[collect *]
group /u_age\.evict_q.*/
group /u_age\.step_slots_i.*/
group /u_age\.evict_report.*/
group /u_age\.refresh_q.*/
group /u_age\.step_ops_o.*/
group /u_age\.age_cfg_i.*/
group /u_age\.evict_o.*/
group /u_age\.refresh_post_i.*/
group /u_age\.refresh_o.*/

[strategy pdr]
use sby
engine abc pdr
