# lip_fifo in flops and on a RAM, and lip_skid, proved by PDR
[tasks]
fifo_flops
fifo_ram
skid

[options]
mode prove

[engines]
abc pdr

[script]
fifo_flops: read_slang -D SYNTHESIS --top queue_formal -G KIND=0 lip_pkg.sv lip_ram_pkg.sv lip_ram_1r1w.sv lip_fifo.sv lip_skid.sv queue_formal.sv
fifo_ram: read_slang -D SYNTHESIS --top queue_formal -G KIND=1 -G DEPTH=8 -G WAIT_RAM=2 lip_pkg.sv lip_ram_pkg.sv lip_ram_1r1w.sv lip_fifo.sv lip_skid.sv queue_formal.sv
skid: read_slang -D SYNTHESIS --top queue_formal -G KIND=2 lip_pkg.sv lip_ram_pkg.sv lip_ram_1r1w.sv lip_fifo.sv lip_skid.sv queue_formal.sv
prep -top queue_formal

[files]
../../../rtl/lip_pkg.sv
../../../rtl/common/lip_ram_pkg.sv
../../../rtl/common/lip_ram_1r1w.sv
../../../rtl/common/lip_fifo.sv
../../../rtl/common/lip_skid.sv
queue_formal.sv
