RING_TESTS := random single_error burst_error nak_error credit_error idle_error bypass circled \
  ack_during_replay rewind_under_load dead_link latency throughput throughput_errors

$(foreach t,$(RING_TESTS),$(call msw_test,ring_$(t),dv/ring/ring.f,tb_ring,+test=$(t),1))
