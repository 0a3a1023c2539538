.PHONY: test-fetch
test-fetch:
	$(MAKE) -C dv/unit/fetch lint test BUILD=$(abspath $(BUILD))/fetch
