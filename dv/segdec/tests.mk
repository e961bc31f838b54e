TESTS += segdec_mixed_16_32
segdec_mixed_16_32.files := dv/segdec/segdec.f
segdec_mixed_16_32.top := tb_segdec_16
segdec_mixed_16_32.args := +test=mixed -G STORE_LANES=4
segdec_mixed_16_32.seed := 1

TESTS += segdec_mixed_16_64
segdec_mixed_16_64.files := dv/segdec/segdec.f
segdec_mixed_16_64.top := tb_segdec_16
segdec_mixed_16_64.args := +test=mixed -G STORE_LANES=8
segdec_mixed_16_64.seed := 2

TESTS += segdec_mixed_16_128
segdec_mixed_16_128.files := dv/segdec/segdec.f
segdec_mixed_16_128.top := tb_segdec_16
segdec_mixed_16_128.args := +test=mixed -G STORE_LANES=16
segdec_mixed_16_128.seed := 3

TESTS += segdec_mixed_32_32
segdec_mixed_32_32.files := dv/segdec/segdec.f
segdec_mixed_32_32.top := tb_segdec_32
segdec_mixed_32_32.args := +test=mixed -G STORE_LANES=4
segdec_mixed_32_32.seed := 4

TESTS += segdec_mixed_32_64
segdec_mixed_32_64.files := dv/segdec/segdec.f
segdec_mixed_32_64.top := tb_segdec_32
segdec_mixed_32_64.args := +test=mixed -G STORE_LANES=8
segdec_mixed_32_64.seed := 5

TESTS += segdec_mixed_32_128
segdec_mixed_32_128.files := dv/segdec/segdec.f
segdec_mixed_32_128.top := tb_segdec_32
segdec_mixed_32_128.args := +test=mixed -G STORE_LANES=16
segdec_mixed_32_128.seed := 6

TESTS += segdec_mixed_64_32
segdec_mixed_64_32.files := dv/segdec/segdec.f
segdec_mixed_64_32.top := tb_segdec_64
segdec_mixed_64_32.args := +test=mixed -G STORE_LANES=4
segdec_mixed_64_32.seed := 7

TESTS += segdec_mixed_64_64
segdec_mixed_64_64.files := dv/segdec/segdec.f
segdec_mixed_64_64.top := tb_segdec_64
segdec_mixed_64_64.args := +test=mixed -G STORE_LANES=8
segdec_mixed_64_64.seed := 8

TESTS += segdec_mixed_64_128
segdec_mixed_64_128.files := dv/segdec/segdec.f
segdec_mixed_64_128.top := tb_segdec_64
segdec_mixed_64_128.args := +test=mixed -G STORE_LANES=16
segdec_mixed_64_128.seed := 9

TESTS += segdec_raw_64_32
segdec_raw_64_32.files := dv/segdec/segdec.f
segdec_raw_64_32.top := tb_segdec_64
segdec_raw_64_32.args := +test=raw -G STORE_LANES=4
segdec_raw_64_32.seed := 10

TESTS += segdec_raw_16_128
segdec_raw_16_128.files := dv/segdec/segdec.f
segdec_raw_16_128.top := tb_segdec_16
segdec_raw_16_128.args := +test=raw -G STORE_LANES=16
segdec_raw_16_128.seed := 11

TESTS += segdec_uniform_64_128
segdec_uniform_64_128.files := dv/segdec/segdec.f
segdec_uniform_64_128.top := tb_segdec_64
segdec_uniform_64_128.args := +test=uniform -G STORE_LANES=16
segdec_uniform_64_128.seed := 12

TESTS += segdec_short_32_64
segdec_short_32_64.files := dv/segdec/segdec.f
segdec_short_32_64.top := tb_segdec_32
segdec_short_32_64.args := +test=short -G STORE_LANES=8
segdec_short_32_64.seed := 13

TESTS += segdec_errors_64_32
segdec_errors_64_32.files := dv/segdec/segdec.f
segdec_errors_64_32.top := tb_segdec_64
segdec_errors_64_32.args := +test=errors -G STORE_LANES=4
segdec_errors_64_32.seed := 14

TESTS += segdec_errors_16_128
segdec_errors_16_128.files := dv/segdec/segdec.f
segdec_errors_16_128.top := tb_segdec_16
segdec_errors_16_128.args := +test=errors -G STORE_LANES=16
segdec_errors_16_128.seed := 15

TESTS += segdec_clear_64_128
segdec_clear_64_128.files := dv/segdec/segdec.f
segdec_clear_64_128.top := tb_segdec_64
segdec_clear_64_128.args := +test=clear -G STORE_LANES=16
segdec_clear_64_128.seed := 16

TESTS += segdec_clear_16_32
segdec_clear_16_32.files := dv/segdec/segdec.f
segdec_clear_16_32.top := tb_segdec_16
segdec_clear_16_32.args := +test=clear -G STORE_LANES=4
segdec_clear_16_32.seed := 17

TESTS += segdec_wrong_64_64
segdec_wrong_64_64.files := dv/segdec/segdec.f
segdec_wrong_64_64.top := tb_segdec_64
segdec_wrong_64_64.args := +test=wrong -G STORE_LANES=8
segdec_wrong_64_64.seed := 18

TESTS += segdec_wrong_16_128
segdec_wrong_16_128.files := dv/segdec/segdec.f
segdec_wrong_16_128.top := tb_segdec_16
segdec_wrong_16_128.args := +test=wrong -G STORE_LANES=16
segdec_wrong_16_128.seed := 19

TESTS += segdec_rate_64_128
segdec_rate_64_128.files := dv/segdec/segdec.f
segdec_rate_64_128.top := tb_segdec_64
segdec_rate_64_128.args := +test=rate -G STORE_LANES=16
segdec_rate_64_128.seed := 20

TESTS += segdec_rate_16_128
segdec_rate_16_128.files := dv/segdec/segdec.f
segdec_rate_16_128.top := tb_segdec_16
segdec_rate_16_128.args := +test=rate -G STORE_LANES=16
segdec_rate_16_128.seed := 21

TESTS += segdec_span4_64_32
segdec_span4_64_32.files := dv/segdec/segdec.f
segdec_span4_64_32.top := tb_segdec_64
segdec_span4_64_32.args := +test=span4 -G STORE_LANES=4
segdec_span4_64_32.seed := 22

TESTS += segdec_partial_64_128
segdec_partial_64_128.files := dv/segdec/segdec.f
segdec_partial_64_128.top := tb_segdec_64
segdec_partial_64_128.args := +test=partial -G STORE_LANES=16
segdec_partial_64_128.seed := 23

TESTS += segdec_partial_16_32
segdec_partial_16_32.files := dv/segdec/segdec.f
segdec_partial_16_32.top := tb_segdec_16
segdec_partial_16_32.args := +test=partial -G STORE_LANES=4
segdec_partial_16_32.seed := 24
