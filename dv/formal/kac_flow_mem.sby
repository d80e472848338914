# Flow memory arbiter proof at two buckets per way, by abc pdr

# The harness drives kac_flow_mem at its ports. The front end holds a lookup
# request until it is granted, and the update engine follows each locking read
# with its write three cycles later, within the read's ways and buckets, and
# requests nothing in between. Both requesters are idle in reset. Two bits of
# each word are shadowed to check that every way returns the word last written
# at the bucket it was asked for. The unit's own formal block is read too, so its
# assertions are proved under the same contracts.

# Two buckets per way is the smallest size the unit accepts, and lookups and
# the engine collide on the same and on different buckets at it. Each way RAM
# then has a single row, so the row select that kac_flow_ram uses above 256
# buckets is not part of the proof. The proof is unbounded, so no depth applies
# to it.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . -D FORMAL kac_pkg.sv kac_flow_pkg.sv kac_ram_sp.sv kac_flow_ram.sv kac_flow_mem.sv kac_flow_mem_formal.sv --top kac_flow_mem_formal
prep -top kac_flow_mem_formal

[files]
kac_flow_mem_formal.sv
../../rtl/kac_pkg.sv
../../rtl/kac_flow_pkg.sv
../../rtl/kac_assert.svh
../../rtl/kac_ram_sp.sv
../../rtl/kac_flow_ram.sv
../../rtl/kac_flow_mem.sv
