-f dv/frame/frame_tb.f
dv/frame/frame_reset_tb.sv
