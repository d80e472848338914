# Reset value of older_q in kac_walk_sched

# Run from a folder in which gold links to the repository and gate to a copy with the fault
# applied, as dv/mutants/run.sh sets it up.

# Read the scheduler at 16 contexts inside its walk environment
[gold]
read_slang -D SYNTHESIS -I gold/rtl --top kac_walk_sched_env gold/rtl/kac_pkg.sv gold/rtl/kac_walk_sched.sv gold/dv/mutants/equiv/kac_walk_sched_env.sv
prep -top kac_walk_sched_env
flatten

[gate]
read_slang -D SYNTHESIS -I gate/rtl --top kac_walk_sched_env gate/rtl/kac_pkg.sv gate/rtl/kac_walk_sched.sv gate/dv/mutants/equiv/kac_walk_sched_env.sv
prep -top kac_walk_sched_env
flatten

# Match the ports only, so that every age bit is proved through the grants over time
[match *]
nodefault
gold-match clk_i,rst_ni,alloc_valid_i,alloc_ctx_i,ready_i,ipv6_i,bank_i,bank_busy_i,finish_req_i,load_req_i
gold-match grant_o,grant_ipv6_o,finish_sel_o,load_sel_o

# Keep the outputs in one partition
[collect *]
group grant_o,grant_ipv6_o,finish_sel_o,load_sel_o

# Induction cannot close this proof, because an unreachable state with a stale age bit and no
# requests holds for any number of cycles. PDR finds the invariant.
[strategy pdr]
use sby
engine abc pdr
