# Scoreboard properties in simulation, run by make formal

FORMAL_SIMS += sva_scoreboard
sva_scoreboard_TOP    := tb_scoreboard_check
sva_scoreboard_FILES  := -f rtl/filelists/dm_scoreboard.f -f rtl/filelists/dm_sim_macros.f \
                         dv/formal/scoreboard/fv_scoreboard_check.sv \
                         dv/formal/scoreboard/fv_scoreboard_order_check.sv \
                         dv/formal/scoreboard/fv_freelist_check.sv \
                         dv/formal/scoreboard/tb_scoreboard_check.sv
sva_scoreboard_SEEDS  := 1 2 3
# The checker resets its shadow synchronously on the block's asynchronous reset, and some
# outputs of the scoreboard are not looked at
sva_scoreboard_VFLAGS := --timescale 1ns/1ps -Wno-SYNCASYNCNET -Wno-UNUSEDSIGNAL
