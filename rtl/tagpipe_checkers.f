// Bound checkers of the tag pipeline, after rtl/tagpipe.f
rtl/checkers/kn_tagpipe_chk.sv
rtl/checkers/kn_tp_array_chk.sv
rtl/checkers/kn_repl_chk.sv
rtl/checkers/kn_replay_q_chk.sv
rtl/checkers/kn_replay_q_binds.sv
rtl/checkers/kn_tagpipe_binds.sv
