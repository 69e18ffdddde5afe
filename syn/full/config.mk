# Full-size build, synthesized and timed
SLV_BUILD = full
include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk
