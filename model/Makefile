# Murphi models of the L2 protocol and the store pipeline

RUN := ./run.sh

.PHONY: all l2_protocol l2_protocol_reset store_pipeline store_pipeline_order clean

all: l2_protocol l2_protocol_reset store_pipeline store_pipeline_order

l2_protocol:
	$(RUN) l2_protocol l2_protocol.m stuck

# Link reset in mid-traffic, with one store so that it finishes in time
l2_protocol_reset:
	$(RUN) l2_protocol_reset l2_protocol.m stuck RESETS=1 STORES=1

# The cycle rule is always enabled, so the liveness property finds deadlocks.
store_pipeline:
	$(RUN) store_pipeline store_pipeline.m off

# Two lines, a remote write and an ordering-mode switch, without the AMO
store_pipeline_order:
	$(RUN) store_pipeline_order store_pipeline.m off LINES=2 BYTES=1 REMOTES=1 SWITCHES=1 AMOS=0

clean:
	rm -rf build
