RING_TESTS := random single_error burst_error nak_error credit_error idle_error bypass circled \
  ack_during_replay rewind_under_load dead_link latency throughput throughput_errors

TESTS += $(addprefix ring_,$(RING_TESTS))

$(foreach t,$(RING_TESTS),$(eval ring_$(t).files := dv/ring/ring.f))
$(foreach t,$(RING_TESTS),$(eval ring_$(t).top := tb_ring))
$(foreach t,$(RING_TESTS),$(eval ring_$(t).args := +test=$(t)))
$(foreach t,$(RING_TESTS),$(eval ring_$(t).seed := 1))
