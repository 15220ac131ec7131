# Running sums of one look against the recomputed window, unbounded (PDR)

FORMAL_JOBS += formal-winsum

.PHONY: formal-winsum
formal-winsum:
	mkdir -p build/formal
	TMPDIR=/tmp sby -f -d build/formal/winsum dv/formal/winsum/winsum.sby prove
