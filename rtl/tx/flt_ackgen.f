rtl/tx/flt_ackgen_pkg.sv
rtl/tx/flt_ackgen_sent.sv
rtl/tx/flt_ackgen_queue.sv
rtl/tx/flt_ackgen_frame.sv
rtl/tx/flt_ackgen_drain.sv
rtl/tx/flt_ackgen.sv
