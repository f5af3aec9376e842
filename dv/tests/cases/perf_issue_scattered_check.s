# the scattered-mask issue rate, failing the test when it is below the target
.include perf_issue_scattered.s
.knob check_issue_rate 0.9
