MODEL_SOURCES := dv/model/wv_model_trim.c dv/model/wv_model_comp.c dv/model/wv_model_comb.c \
                 dv/model/wv_model_dither.c dv/model/wv_model_dist.c \
                 dv/model/wv_model_phase.c

TESTS += test-model_selftest
test-model_selftest:
	@mkdir -p $(BUILD)/model_selftest
	gcc -std=c11 -O2 -Wall -Wextra -Idv/model -o $(BUILD)/model_selftest/test_model \
	  dv/model/test_model.c $(MODEL_SOURCES)
	dv/scripts/run_test.sh model_selftest 60 $(BUILD)/model_selftest/test_model

MODEL_SOURCES += dv/model/wv_model_telem.c

TESTS += test-model_telem
test-model_telem:
	@mkdir -p $(BUILD)/model_telem
	gcc -std=c11 -O2 -Wall -Wextra -Idv/model -o $(BUILD)/model_telem/test_model_telem \
	  dv/model/test_model_telem.c dv/model/wv_model_telem.c
	dv/scripts/run_test.sh model_telem 60 $(BUILD)/model_telem/test_model_telem
