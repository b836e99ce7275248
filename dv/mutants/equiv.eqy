[gold]
read_slang -I gold/rtl/include @FILES_GOLD@ --top @TOP@ @BOXES@
prep -top @TOP@
async2sync

[gate]
read_slang -I gate/rtl/include @FILES_GATE@ --top @TOP@ @BOXES@
prep -top @TOP@
async2sync

[match *]
@NOMATCH@
[collect *]
@GROUP@
[strategy sat]
use sat
depth 2
timeout 10

[strategy pdr]
use sby
engine abc pdr
