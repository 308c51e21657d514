# Original and mutated unit, from the file lists that dv/formal/mutant_eqy.sh writes
[gold]
read_slang -f build/formal/mutant/gold.f
prep -auto-top

[gate]
read_slang -f build/formal/mutant/gate.f
prep -auto-top

[strategy sat]
use sat
depth 5
