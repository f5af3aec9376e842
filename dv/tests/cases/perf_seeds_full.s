# the full-mask stream of perf_issue_full with the collect-latency median checked as well, run on ten seeds by make perf-seeds
.include perf_issue_full.s
.knob check_collect_median 2
