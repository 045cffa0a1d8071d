-f dv/frame/frame_tb.f
dv/frame/frame_small_tb.sv
