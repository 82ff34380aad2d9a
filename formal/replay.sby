# Retry buffer and replay controller at 4-bit numbers, 4 slots and 2 beats per flit. The data
# proofs compare bit 0 of each beat and bit 144, the first bit of the stored CRC. The proof of the
# buffer alone cuts the RAM's decode out, because with its XOR trees pdr ran past the time limit.
[tasks]
control
data
data_unit
progress
cover

[options]
control: mode prove
control: timeout 3600
data: mode prove
data: timeout 900
data_unit: mode bmc
data_unit: depth 16
data_unit: timeout 300
progress: mode bmc
progress: depth 20
progress: timeout 300
cover: mode cover
cover: depth 20
cover: timeout 300

[engines]
control: abc --keep-going pdr
data: abc --keep-going pdr
data_unit: abc bmc3
progress: abc bmc3
cover: smtbmc yices

[script]
control: read_slang -D UM_FORMAL -F replay.f -F checker.f --top um_replay_formal -G CHECK_DATA=0 -G CHECK_PROGRESS=0
control: prep -top um_replay_formal
data: read_slang -D UM_FORMAL -F buffer.f --top um_retry_buffer_formal -G DATA_MASK=256'h1000000000000000000000000000000000001
data: cutpoint w:u_dut.u_ram.decoded_data w:u_dut.u_ram.decoded_single w:u_dut.u_ram.decoded_double
data: prep -top um_retry_buffer_formal
data_unit: read_slang -D UM_FORMAL -F replay.f --top um_replay_formal -G CHECK_CONTROL=0 -G CHECK_PROGRESS=0 -G DATA_MASK=256'h1000000000000000000000000000000000001
data_unit: prep -top um_replay_formal
progress: read_slang -D UM_FORMAL -F replay.f --top um_replay_formal -G CHECK_CONTROL=0 -G CHECK_DATA=0
progress: prep -top um_replay_formal
cover: read_slang -D UM_FORMAL -F replay.f --top um_replay_formal -G DATA_MASK=256'h1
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
um_replay_formal.sv
um_retry_buffer_formal.sv
