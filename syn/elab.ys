# whole-design elaboration checks
read_slang -f rtl/pd_top.f --top pd_top
hierarchy -check -top pd_top
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert
