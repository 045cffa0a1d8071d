TESTS += frame_chain
frame_chain_CMD = $(call sim_cmd,dv/frame/frame_tb.f,tb_frame,1,+seed=1)

TESTS += frame_chain_random
frame_chain_random_CMD = $(call sim_cmd_random,dv/frame/frame_tb.f,tb_frame,2,+seed=2,cbm_framesync)

TESTS += frame_chain_small
frame_chain_small_CMD = $(call sim_cmd,dv/frame/frame_small_tb.f,tb_frame_small,3,+seed=3)

TESTS += frame_chain_reset
frame_chain_reset_CMD = $(call sim_cmd,dv/frame/frame_reset_tb.f,tb_frame_reset,4,+seed=4)

TESTS += frame_epoch_queue
frame_epoch_queue_CMD = $(call sim_cmd,dv/frame/epoch_tb.f,tb_epoch,1,)

TESTS += frame_sweep
frame_sweep_CMD = $(PYTHON) dv/frame/sweep_frame.py --cases 400 --seed 1

TESTS += frame_sync_rates
frame_sync_rates_CMD = $(PYTHON) dv/frame/sync_rates.py --seed 1

# frame sync against a model of its rules: threshold, candidates, lock on the CRC, flywheel
TESTS += frame_sync_rules
frame_sync_rules_CMD = $(call sim_cmd,dv/frame/framesync_tb.f,tb_framesync,5,+seed=5)

# detection exactly at the threshold, and the flywheel window with fly_window equal to epoch_len
TESTS += frame_sync_edges
frame_sync_edges_CMD = $(call sim_cmd,dv/frame/framesync_edge_tb.f,tb_framesync_edge,6,)

# the ToA window's restart on a strobe gap or a step backwards, its run count and the wrap of the frame counter
TESTS += frame_toa_window
frame_toa_window_CMD = $(call sim_cmd,dv/frame/toa_window_tb.f,tb_toa_window,7,)
