rtl/record/cg_rec_fifo.sv
rtl/record/cg_rec_dump_buf.sv
rtl/record/cg_rec_regs.sv
rtl/record/cg_rec_build.sv
rtl/record/cg_rec_axi.sv
rtl/record/cg_rec_writer.sv
