RING_TESTS := random single_error burst_error nak_error credit_error idle_error bypass circled \
  ack_during_replay rewind_under_load short_break latency throughput throughput_errors \
  crc_credit_burst fail_full fail_dead fail_handshake stale_reset fail_queued

$(foreach t,$(RING_TESTS),$(call msw_test,ring_$(t),dv/ring/ring.f,tb_ring,+test=$(t),1))
