#!/usr/bin/env perl
# Mutant candidates for draw.sh
#
# Usage: faults.pl PACKAGE FILE...
# Prints one line per candidate: file, line, kind, fault, old text, new text.
# The package is read only for its enum members.
use strict;
use warnings;

my ($package, @files) = @ARGV;

# Enum members, each mapped to the next member of its own enum
my %next_member;
for my $file ($package, @files) {
  open my $fh, '<', $file or die "$file: $!\n";
  my $text = do { local $/; <$fh> };
  close $fh;
  $text =~ s{//[^\n]*}{}g;
  $text =~ s{/\*.*?\*/}{}gs;
  while ($text =~ /\benum\b[^{;]*\{([^}]*)\}/g) {
    my @members = grep { /^\w+$/ } map { my $m = $_; $m =~ s/=.*//s; $m =~ s/^\s+|\s+$//g; $m } split /,/, $1;
    next if @members < 2;
    for my $i (0 .. $#members) {
      $next_member{$members[$i]} = $members[($i + 1) % @members];
    }
  }
}

my $balanced = qr/((?:[^()]++|\((?1)\))*)/;

# Fault operators, in a fixed order. Each returns the changed code or undef.
my @operators = (
  ['eq-ne', sub { my $c = shift; $c =~ s/ == / != / ? $c : undef }],
  ['ne-eq', sub { my $c = shift; $c =~ s/ != / == / ? $c : undef }],
  ['and-or', sub { my $c = shift; $c =~ s/ && / || / ? $c : undef }],
  ['or-and', sub { my $c = shift; $c =~ s/ \|\| / && / ? $c : undef }],
  ['constant-flip', sub {
    my $c = shift;
    return $c if $c =~ s/1'b([01])/"1'b" . (1 - $1)/e;
    return $c if $c =~ s/(?<![\w'])'([01])\b/"'" . (1 - $1)/e;
    undef;
  }],
  ['plus-minus', sub { my $c = shift; $c =~ s/ \+ (1'b1|1)\b/ - $1/ ? $c : undef }],
  ['less-or-equal', sub { my $c = shift; $c =~ s/ < / <= / ? $c : undef }],
  ['greater-or-equal', sub { my $c = shift; $c =~ s/ > / >= / ? $c : undef }],
  ['strictly-greater', sub { my $c = shift; $c =~ s/ >= / > / ? $c : undef }],
  ['strictly-less', sub {
    my $c = shift;
    return undef unless $c =~ /^\s*(?:end\s+)?(?:else\s+)?(?:if|assign)\b/;
    $c =~ s/ <= / < / ? $c : undef;
  }],
  ['index-plus-one', sub {
    my $c = shift;
    my $from = $c =~ /^[^=]*?[^=!<>]<?=(?!=)/ ? $+[0] : 0;
    my $right = substr($c, $from);
    $right =~ s/\[([a-z_][a-z0-9_]*)\]/[$1 + 1]/ or return undef;
    substr($c, 0, $from) . $right;
  }],
  ['condition-negated', sub { my $c = shift; $c =~ s/\bif \($balanced\)/if (!($1))/ ? $c : undef }],
  ['state-swap', sub {
    my $c = shift;
    while ($c =~ /(?<!['\w])([A-Z][A-Z0-9_]*)\b/g) {
      my ($name, $at) = ($1, $-[1]);
      next unless exists $next_member{$name};
      substr($c, $at, length $name) = $next_member{$name};
      return $c;
    }
    undef;
  }],
  ['enable-forced', sub {
    my $c = shift;
    $c =~ /^\s*(?:assign\s+)?[\w.]*(?:_en|enable|_we|_ce|_load|_write)(?:_\w+)?(?:\[[^\]]*\])?\s*<?=\s*(.+);/ or return undef;
    return undef if $1 =~ /^(?:1'b[01]|'[01])$/;
    $c =~ s/(<?=)\s*.+;/$1 1'b1;/;
    $c;
  }],
  ['and-to-or', sub { my $c = shift; $c =~ s/ & / | / ? $c : undef }],
  ['or-to-and', sub { my $c = shift; $c =~ s/ \| / & / ? $c : undef }],
  ['not-dropped', sub { my $c = shift; $c =~ s/[!~](?=[\w(])// ? $c : undef }],
);

my $control_names = qr/valid|ready|state|busy|hold|idle|enable|_en\b|grant|pend|done|full|empty
  |count|ptr|fire|load|block|mark|free|active|owe|start|stall|restart|flush|clear|_we\b|_ce\b
  |select|sel\b|hit|match|stale|epoch|attempt|level|tree|lru|victim|priority|one_?hot|mask|write/xi;

my $data_names = qr/(?:^|_)(?:data|payload|ppn|offset|perm|addr|tag|page|size|pick|entry|result
  |resp|req)(?:_|\d|$)/xi;
my $decision = qr/==|!=|&&|\|\||\?| [<>]=? |^\s*[!~]/;

# Control logic decides: a condition, a case label, a comparison, or an
# assignment to a control signal. Data logic carries values.
sub kind_of {
  my $code = shift;
  return 'control' if $code =~ /^(?:end\s+)?(?:else\s+)?(?:if|case|unique|priority)\b/;
  return 'control' if $code =~ /^[\w:, ]+:(?:\s*begin)?$/;
  if ($code =~ /^(?:assign\s+)?(?:[\w:, ]+:\s*)?([\w.\[\]+ -]+?)\s*<?=(?!=)\s*(.*)$/) {
    my ($left, $right) = ($1, $2);
    $left =~ s/\[[^\]]*\]//g;
    $left =~ s/^.*\.//;
    return 'control' if $right =~ $decision || $right =~ /^1'b[01];/ || $left =~ $control_names;
    return 'data' if $left =~ $data_names;
    return $right =~ $control_names ? 'control' : 'data';
  }
  return ($code =~ $decision || $code =~ $control_names) ? 'control' : 'data';
}

my $skip_words = qr/^(?:logic|wire|reg|bit|int|integer|byte|shortint|longint|genvar|localparam
  |parameter|typedef|import|export|input|output|inout|module|endmodule|function|endfunction|task
  |endtask|package|endpackage|generate|endgenerate|interface|endinterface|always_ff|always_comb
  |always_latch|initial|final|for|struct|enum|return)\b/x;

for my $file (@files) {
  open my $fh, '<', $file or die "$file: $!\n";
  my $in_comment = 0;
  my $number = 0;
  while (my $line = <$fh>) {
    $number++;
    chomp $line;
    if ($in_comment) {
      $in_comment = 0 if $line =~ m{\*/};
      next;
    }
    if ($line =~ m{^\s*/\*} && $line !~ m{\*/}) {
      $in_comment = 1;
      next;
    }
    next if $line =~ /\t|"/;

    my $text = $line;
    $text =~ s/^\s+|\s+$//g;
    next if $text eq '' || $text =~ m{^//};

    my ($code, $comment) = ($text, '');
    if ($text =~ m{^(.*?)(\s*//.*)$}) {
      ($code, $comment) = ($1, $2);
    }

    # Declarations, ports, instance brackets and structure
    next if $code =~ $skip_words;
    next if $code =~ /^[\w:]+_t\b/;
    next if $code =~ /^[A-Z][A-Z0-9_]*\s*(?:=\s*[^,;]+)?,?$/;
    next if $code =~ /\brst_n\b/;
    next if $code =~ /\bif \(([^a-z]*)\)/ && $1 !~ /\b[a-z]/;
    next if $code =~ /^[.)]/ || $code =~ /\($/;
    next if $code =~ /\$|\bassert\b|\bcover\b|\bassume\b/;
    my $rest = $code;
    $rest =~ s/^(?:end|else|begin|unique|priority|\s|:\s*\w+)+//;
    next if $rest =~ /^[\s;]*$/;

    my @applicable;
    for my $operator (@operators) {
      my $changed = $operator->[1]->($code);
      push @applicable, [$operator->[0], $changed] if defined $changed && $changed ne $code;
    }
    next unless @applicable;

    my $pick = $applicable[unpack('%32C*', "$file:$number") % @applicable];
    my $kind = kind_of($code);
    print join("\t", $file, $number, $kind, $pick->[0], $text, $pick->[1] . $comment), "\n";
  }
  close $fh;
}
