# the one-row stream of perf_issue_row with the collect-latency median checked as well, run on ten seeds by make perf-seeds
.include perf_issue_row.s
.knob check_collect_median 2
