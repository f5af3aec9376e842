# the scattered-mask stream of perf_issue_scattered with the collect-latency median checked as well, run on ten seeds by make perf-seeds
.include perf_issue_scattered.s
.knob check_collect_median 2
