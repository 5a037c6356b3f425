# kn_replay_q at its own size (8 slots).
# backstop: from its push, an operation is queued for at most BACKSTOP
# (1,024) cycles in which it is neither offered to ingress, held back by an
# older operation of its line, nor passed over for an older or a starved
# operation that is offered; unbounded (1-induction over the invariants of
# the harness).
# pick: a woken operation that no older operation of its line holds back is
# passed over for other pops at most STARVE_PASSES + 7 = 23 times before it
# is popped, with ingress free to leave any offer untaken; unbounded
# (1-induction).
# cover: at a backstop of 4, an operation is offered after the full count,
# also with an older operation in the queue, the backstop wakes an operation
# that is not the oldest, and it fires twice.
[tasks]
backstop
pick
cover

[options]
backstop: mode prove
backstop: depth 1
pick: mode prove
pick: depth 1
cover: mode cover
cover: depth 16

[engines]
backstop: smtbmc yices
pick: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
backstop: read_slang -D KN_BACKSTOP -D KN_INVARIANTS kn_pkg.sv kn_tagpipe_pkg.sv kn_replay_q.sv kn_replay_q_formal.sv --top kn_replay_q_formal
pick: read_slang -D KN_PICK -D KN_INVARIANTS -D KN_PICK_INVARIANTS kn_pkg.sv kn_tagpipe_pkg.sv kn_replay_q.sv kn_replay_q_formal.sv --top kn_replay_q_formal
cover: read_slang -D KN_COVER -G BACKSTOP=4 kn_pkg.sv kn_tagpipe_pkg.sv kn_replay_q.sv kn_replay_q_formal.sv --top kn_replay_q_formal
prep -top kn_replay_q_formal

[files]
../../rtl/common/kn_pkg.sv
../../rtl/slice/kn_tagpipe_pkg.sv
../../rtl/slice/kn_replay_q.sv
kn_replay_q_formal.sv
