[options]
mode cover
depth 8

[engines]
smtbmc

[script]
read_slang -G LANES=8 -G DEPTH=16 -G ROOM=8 --top tf_ilv_net_formal tf_ilv_net.v tf_ilv_net_formal.sv
prep -top tf_ilv_net_formal

[files]
../../../rtl/eng/tf_ilv_net.v
tf_ilv_net_formal.sv
tf_ilv_net_harness.svh
tf_ilv_net_fifo_checks.svh
tf_ilv_net_crowd_cover.svh
