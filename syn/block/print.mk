include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# One variable of the flow configuration, expanded, on one line
print-%:
	@:$(info $($*))
