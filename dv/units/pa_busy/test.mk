# Primitive assembly busy output in sparse directed traffic
UNIT_TESTS += pa_busy
pa_busy_TOP := tb_pa_busy
pa_busy_FILES := -f rtl/filelists/dm_pa.f dv/units/pa_busy/tb_pa_busy.sv
pa_busy_CPP :=
pa_busy_ARGS :=
pa_busy_SEEDS := 1
pa_busy_TIMEOUT := 60
# The checker keeps its counters in blocking assignments inside its clocked process, and
# samples the reset there as well as driving the design's asynchronous reset with it
pa_busy_VFLAGS := -Wno-BLKSEQ -Wno-SYNCASYNCNET
