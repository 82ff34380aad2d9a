# Retry buffer and replay controller at 4-bit numbers, 4 slots and 2 beats per flit. Every proof
# is a k-induction that the lemmas make inductive, at the smallest depth that passes. The data
# proofs compare every bit of each beat, where yices had not finished after four minutes and
# bitwuzla takes one or two.
[tasks]
control
progress
data
data_unit
cover

[options]
control: mode prove
control: depth 3
control: timeout 50
progress: mode prove
progress: depth 5
progress: timeout 60
data: mode prove
data: depth 3
data: timeout 250
data_unit: mode prove
data_unit: depth 3
data_unit: timeout 330
cover: mode cover
cover: depth 20
cover: timeout 100

[engines]
control: smtbmc yices
progress: smtbmc yices
data: smtbmc bitwuzla
data_unit: smtbmc bitwuzla
cover: smtbmc yices

[script]
control: read_slang -D UM_FORMAL -F replay.f -F checker.f --top um_replay_formal -G CHECK_DATA=0 -G CHECK_PROGRESS=0
control: prep -top um_replay_formal
# The checker's own assertions are proved by the control task
progress: read_slang -D UM_FORMAL -F replay.f -F checker.f --top um_replay_formal -G CHECK_CONTROL=0 -G CHECK_DATA=0
progress: prep -top um_replay_formal
progress: chformal -assert -remove c:u_dut.u_replay_checker.*
# The buffer alone, with the RAM's decode cut out and its output taken as the stored word
data: read_slang --no-implicit-memories -D UM_FORMAL -F buffer.f --top um_retry_buffer_formal
data: cutpoint w:u_dut.u_ram.decoded_data w:u_dut.u_ram.decoded_single w:u_dut.u_ram.decoded_double
data: prep -top um_retry_buffer_formal
# The whole unit with the decode and a zero syndrome in every group
data_unit: read_slang --no-implicit-memories -D UM_FORMAL -F replay.f -F checker.f --top um_replay_formal -G CHECK_CONTROL=0 -G CHECK_PROGRESS=0
data_unit: prep -top um_replay_formal
data_unit: chformal -assert -remove c:u_dut.u_replay_checker.*
cover: read_slang -D UM_FORMAL -F replay.f --top um_replay_formal -G CHECK_LEMMAS=0 -G DATA_MASK=256'h1
cover: prep -top um_replay_formal

[files]
replay.f
checker.f
buffer.f
../rtl/um_pkg.sv
../rtl/if/um_retry_if.sv
../rtl/if/um_rx_lc_if.sv
../rtl/if/um_alarm_if.sv
../rtl/if/um_link_status_if.sv
../rtl/lib/um_secded_pkg.sv
../rtl/lib/um_secded_encode.sv
../rtl/lib/um_secded_decode.sv
../rtl/lib/um_ram_1p.sv
../rtl/lib/um_ram_1p_ecc.sv
../rtl/lib/um_vote_reg.sv
../rtl/replay/um_retry_buffer.sv
../rtl/replay/um_replay_queue.sv
../rtl/replay/um_replay_controller.sv
../rtl/replay/um_replay.sv
../dv/checkers/um_reset_seen.sv
../dv/checkers/um_replay_checker.sv
um_replay_props.sv
um_replay_lemmas.sv
um_retry_buffer_lemmas.sv
um_retry_data_lemmas.sv
um_replay_formal.sv
um_retry_buffer_formal.sv
