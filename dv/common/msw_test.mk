# $(call msw_test,name,file list,top,plusargs,seed[,module started from a random state])
define msw_test_rule
TESTS += $(1)
$(1).files := $(2)
$(1).top := $(3)
$(1).args := $(4)
$(1).seed := $(5)
$(1).random_init := $(6)
endef

msw_test = $(eval $(call msw_test_rule,$(1),$(2),$(3),$(4),$(5),$(6)))
