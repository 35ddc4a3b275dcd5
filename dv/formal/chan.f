ldg_pkg.sv
ldg_formal_ram_1p.sv
ldg_chan_state.sv
ldg_chan_buf.sv
ldg_formal_chan.sv
