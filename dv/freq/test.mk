TESTS += test-freq_response
test-freq_response:
	@mkdir -p $(BUILD)/freq_response
	gcc -shared -fPIC -O2 -Wall -Wextra -Idv/model -o $(BUILD)/freq_response/libwv_model.so \
	  $(filter-out dv/model/test_model%.c,$(wildcard dv/model/*.c))
	dv/scripts/run_test.sh freq_response 120 python3 dv/freq/check_response.py \
	  $(BUILD)/freq_response/libwv_model.so
