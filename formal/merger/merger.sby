# Client-out merger, three sources of at most 4, 3 and 2 beats a message.
# order: whole messages, exact output and at most one message of every other
# source while one waits, with any output stall and source gaps.
# steady: the output always ready and no gaps inside a message, which adds
# the wait bound in cycles. cover: that bound is reached by every source.
# Both proofs are unbounded, by k-induction at depth 12.
[tasks]
order
steady
cover

[options]
order: mode prove
steady: mode prove
depth 12
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS -G STEADY=0 --top merger_formal alb_ptr_pkg.sv alb_host_merger.sv merger_formal.sv
steady: read_slang -D SYNTHESIS -G STEADY=1 --top merger_formal alb_ptr_pkg.sv alb_host_merger.sv merger_formal.sv
cover: read_slang -D SYNTHESIS -G STEADY=1 --top merger_formal alb_ptr_pkg.sv alb_host_merger.sv merger_formal.sv
prep -top merger_formal

[files]
../../rtl/common/alb_ptr_pkg.sv
../../rtl/host/alb_host_merger.sv
merger_formal.sv
